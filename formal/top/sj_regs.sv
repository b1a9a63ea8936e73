// Cut register file for the top-level proof. Software commands arrive as free
// pulses under the same guards the APB register file applies, so a proof
// reaches committed namespaces, loads and zeroizes without APB sequences.
module sj_regs
  import sj_pkg::*;
#(
    parameter int Lanes = 1,
    parameter int NumSlots = 32,
    parameter int NumCtx = 64,
    parameter int NumNs = 8,
    parameter int NumErrSrc = 8
) (
    input logic clk,
    input logic rst_n,

    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [  ApbAddrW-1:0] paddr,
    input  logic [  ApbDataW-1:0] pwdata,
    input  logic [ApbDataW/8-1:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [  ApbDataW-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    input  logic rot_kek_valid,
    output logic irq,

    output logic                     reg_scope_commit,
    output logic                     reg_scope_disable,
    output logic           [NsW-1:0] reg_scope_ns,
    output ns_stage_t                reg_scope_stage,
    input  logic                     scope_reg_busy,
    input  logic                     scope_reg_done,
    input  commit_result_e           scope_reg_result,
    input  ns_entry_t                scope_reg_entry,

    output logic                     reg_km_load_start,
    output load_cmd_t                reg_km_load_cmd,
    input  logic                     km_reg_load_busy,
    input  logic                     km_reg_load_done,
    input  load_result_e             km_reg_load_result,
    output logic                     reg_km_zero_start,
    output logic         [SlotW-1:0] reg_km_zero_slot,
    input  logic                     km_reg_zero_busy,
    input  logic                     km_reg_zero_done,
    input  logic                     km_reg_ready,
    output logic         [SlotW-1:0] reg_km_sel,
    input  slot_state_t              km_reg_state,

    output logic    [CtxW-1:0] reg_ctx_sel,
    input  logic               ctx_reg_busy,
    input  logic               ctx_reg_dir,
    input  logic               ctx_reg_pending,
    input  logic               ctx_reg_refuse_valid,
    input  refuse_e            ctx_reg_refuse_cause,
    input  logic    [CtxW-1:0] ctx_reg_refuse_ctx,

    input logic     [NumErrSrc-1:0] err_valid,
    input err_rpt_t [NumErrSrc-1:0] err_rpt
);

  // These nets have no driver on purpose. The proof script turns them into
  // free inputs with setundef -anyseq, because read_slang ignores anyseq.
  (* anyseq *)logic                  any_commit;
  (* anyseq *)logic                  any_disable;
  (* anyseq *)logic      [  NsW-1:0] any_ns;
  (* anyseq *)ns_stage_t             any_stage;
  (* anyseq *)logic                  any_load;
  (* anyseq *)load_cmd_t             any_load_cmd;
  (* anyseq *)logic                  any_zero;
  (* anyseq *)logic      [SlotW-1:0] any_zero_slot;

  // Guards of the APB command registers
  assign reg_scope_commit    = any_commit && !any_disable && !scope_reg_busy;
  assign reg_scope_disable   = any_disable && !any_commit && !scope_reg_busy;
  assign reg_scope_ns        = any_ns;
  assign reg_scope_stage     = any_stage;
  assign reg_km_load_start   = any_load && km_reg_ready && !km_reg_load_busy;
  assign reg_km_load_cmd     = any_load_cmd;
  assign reg_km_zero_start   = any_zero && km_reg_ready && !km_reg_zero_busy;
  assign reg_km_zero_slot    = any_zero_slot;

  // The status and APB read paths are tied off
  assign reg_km_sel          = '0;
  assign reg_ctx_sel         = '0;
  assign prdata              = '0;
  assign pready              = 1'b0;
  assign pslverr             = 1'b0;
  assign irq                 = 1'b0;

  logic unused_inputs;
  assign unused_inputs = ^{psel, penable, pwrite, paddr, pwdata, pstrb, pprot, rot_kek_valid,
                           scope_reg_done, scope_reg_result, scope_reg_entry, km_reg_load_done,
                           km_reg_load_result, km_reg_zero_done, km_reg_state, ctx_reg_busy,
                           ctx_reg_dir, ctx_reg_pending, ctx_reg_refuse_valid,
                           ctx_reg_refuse_cause, ctx_reg_refuse_ctx, err_valid, err_rpt, rst_n,
                           clk};

endmodule
