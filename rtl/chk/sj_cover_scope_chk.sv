// Scope cover points of the test plan, on unit resolutions that succeed
module sj_cover_scope_chk
  import sj_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   twk_scope_valid,
    input scope_req_t             twk_scope_req,
    input logic                   scope_twk_valid,
    input scope_rsp_t             scope_twk_rsp,
    input logic                   req_rotate,
    input logic       [      3:0] req_modulus_m1,
    input logic       [      5:0] req_shift,
    input logic       [UnitW-1:0] req_first_unit,
    input logic       [UnitW-1:0] req_last_unit
);

  localparam int NumMod = 16;
  localparam logic [UnitW-1:0] LastUnit = '1;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Request side. A resolution returns exactly ScopeLatency cycles later.
  logic [UnitW-1:0] key_mask;
  logic [UnitW-1:0] key_offset;
  logic rotate_req;
  logic linear_req;
  logic [NumMod-1:0] rotate_hit;
  logic linear_key_first;
  logic linear_key_last;
  logic resolved;

  assign key_mask = (UnitW'(1) << req_shift) - UnitW'(1);
  assign key_offset = twk_scope_req.unit & key_mask;
  assign rotate_req = twk_scope_valid && req_rotate;
  assign linear_req = twk_scope_valid && !req_rotate && (req_shift != '0);
  assign linear_key_first = linear_req && (key_offset == '0) &&
      (twk_scope_req.unit != req_first_unit);
  assign linear_key_last = linear_req && (key_offset == key_mask) &&
      (twk_scope_req.unit != req_last_unit);
  assign resolved = scope_twk_valid && !scope_twk_rsp.fail;

  for (genvar modulus = 1; modulus <= NumMod; modulus++) begin : g_modulus
    assign rotate_hit[modulus-1] = rotate_req && (req_modulus_m1 == 4'(modulus - 1));
  end

  // verilog_format: off
  // Rotation moduli
  rotate_m_1  : cover property (rotate_hit[0] ##ScopeLatency resolved);
  rotate_m_2  : cover property (rotate_hit[1] ##ScopeLatency resolved);
  rotate_m_3  : cover property (rotate_hit[2] ##ScopeLatency resolved);
  rotate_m_4  : cover property (rotate_hit[3] ##ScopeLatency resolved);
  rotate_m_5  : cover property (rotate_hit[4] ##ScopeLatency resolved);
  rotate_m_6  : cover property (rotate_hit[5] ##ScopeLatency resolved);
  rotate_m_7  : cover property (rotate_hit[6] ##ScopeLatency resolved);
  rotate_m_8  : cover property (rotate_hit[7] ##ScopeLatency resolved);
  rotate_m_9  : cover property (rotate_hit[8] ##ScopeLatency resolved);
  rotate_m_10 : cover property (rotate_hit[9] ##ScopeLatency resolved);
  rotate_m_11 : cover property (rotate_hit[10] ##ScopeLatency resolved);
  rotate_m_12 : cover property (rotate_hit[11] ##ScopeLatency resolved);
  rotate_m_13 : cover property (rotate_hit[12] ##ScopeLatency resolved);
  rotate_m_14 : cover property (rotate_hit[13] ##ScopeLatency resolved);
  rotate_m_15 : cover property (rotate_hit[14] ##ScopeLatency resolved);
  rotate_m_16 : cover property (rotate_hit[15] ##ScopeLatency resolved);

  // Linear key boundaries inside the namespace's range
  linear_first_unit_of_key : cover property (linear_key_first ##ScopeLatency resolved);
  linear_last_unit_of_key  : cover property (linear_key_last ##ScopeLatency resolved);

  // Top of the unit numbers
  unit_at_top : cover property (twk_scope_valid && twk_scope_req.unit == LastUnit ##ScopeLatency resolved);
  // verilog_format: on

endmodule

bind sj_scope sj_cover_scope_chk u_cover_scope_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .twk_scope_valid(twk_scope_valid),
    .twk_scope_req  (twk_scope_req),
    .scope_twk_valid(scope_twk_valid),
    .scope_twk_rsp  (scope_twk_rsp),
    .req_rotate     (res_view.rotate),
    .req_modulus_m1 (res_view.modulus_m1),
    .req_shift      (res_view.shift),
    .req_first_unit (res_view.first_unit),
    .req_last_unit  (res_view.last_unit)
);
