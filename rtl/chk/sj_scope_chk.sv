// Checks for sj_scope
module sj_scope_chk
  import sj_pkg::*;
#(
    parameter int NumSlots = 32,
    parameter int NumNs = 8
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     reg_scope_commit,
    input logic                     reg_scope_disable,
    input logic           [NsW-1:0] reg_scope_ns,
    input ns_entry_t                scope_reg_entry,
    input logic           [NsW-1:0] ctx_scope_ns,
    input ns_entry_t                scope_ctx_entry,
    input logic                     scope_reg_busy,
    input logic                     scope_reg_done,
    input commit_result_e           scope_reg_result,
    input logic                     twk_scope_valid,
    input logic                     scope_twk_valid,
    input scope_rsp_t               scope_twk_rsp,
    input ns_entry_t                table_q          [NumNs]
);

  localparam int CountW = $clog2(ScopeLatency + 2);
  localparam int IdxW = (NumNs > 1) ? $clog2(NumNs) : 1;

  // Requests in flight
  logic [CountW-1:0] in_flight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else if (twk_scope_valid != scope_twk_valid) begin
      in_flight_q <= twk_scope_valid ? in_flight_q + 1'b1 : in_flight_q - 1'b1;
    end
  end

  in_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight_q <= CountW'(ScopeLatency));

  no_response_from_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
    scope_twk_valid |-> (in_flight_q != '0) || twk_scope_valid);

  response_after_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    twk_scope_valid |-> ##ScopeLatency scope_twk_valid);

  passed_slot_exists :
  assert property (@(posedge clk) disable iff (!rst_n)
    scope_twk_valid && !scope_twk_rsp.fail |-> {1'b0, scope_twk_rsp.slot} < (SlotW + 1)'(NumSlots));

  // Command handshake
  one_command_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) !(reg_scope_commit && reg_scope_disable));

  done_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) !(scope_reg_done && scope_reg_busy));

  done_is_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) scope_reg_done |=> !scope_reg_done);

  done_follows_busy :
  assert property (@(posedge clk) disable iff (!rst_n) scope_reg_done |-> $past(scope_reg_busy));

  result_held :
  assert property (@(posedge clk) disable iff (!rst_n) !scope_reg_done |-> $stable(
      scope_reg_result
  ));

  // Lookups show the table of the cycle before, as it was before that
  // cycle's write
  function automatic ns_entry_t table_at(input logic [NsW-1:0] ns);
    return ({1'b0, ns} < (NsW + 1)'(NumNs)) ? table_q[IdxW'(ns)] : '0;
  endfunction

  lookup_reg_registered :
  assert property (@(posedge clk) disable iff (!rst_n) scope_reg_entry == $past(
      table_at(reg_scope_ns)
  ));

  lookup_ctx_registered :
  assert property (@(posedge clk) disable iff (!rst_n) scope_ctx_entry == $past(
      table_at(ctx_scope_ns)
  ));

  // Every enabled entry passed its commit checks
  for (genvar ns = 0; ns < NumNs; ns++) begin : g_entry
    entry_range_ordered :
    assert property (@(posedge clk) disable iff (!rst_n)
      table_q[ns].enable |-> table_q[ns].first_unit <= table_q[ns].last_unit);

    entry_unit_size :
    assert property (@(posedge clk) disable iff (!rst_n)
      table_q[ns].enable |-> table_q[ns].unit_bytes >= 16 && table_q[ns].unit_bytes <= (1 << 24));

    entry_rotation_slots :
    assert property (@(posedge clk) disable iff (!rst_n)
      table_q[ns].enable && table_q[ns].rotate |->
        {1'b0, table_q[ns].base} + (SlotW + 1)'(table_q[ns].modulus_m1) < (SlotW + 1)'(NumSlots));
  end

endmodule

bind sj_scope sj_scope_chk #(
    .NumSlots(NumSlots),
    .NumNs   (NumNs)
) u_scope_chk (.*);
