// Slot state, read port and command handshake checks for sj_keymgr
module sj_keymgr_chk
  import sj_pkg::*;
#(
    parameter  int NumSlots = 32,
    localparam int SlotIdxW = (NumSlots > 1) ? $clog2(NumSlots) : 1
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        km_reg_ready,
    input logic                        reg_km_load_start,
    input load_cmd_t                   reg_km_load_cmd,
    input logic                        km_reg_load_busy,
    input logic                        km_reg_load_done,
    input load_result_e                km_reg_load_result,
    input logic                        reg_km_zero_start,
    input logic         [   SlotW-1:0] reg_km_zero_slot,
    input logic                        km_reg_zero_busy,
    input logic                        km_reg_zero_done,
    input logic                        seq_km_enc_rd,
    input logic         [   SlotW-1:0] seq_km_enc_slot,
    input key_rsp_t                    km_seq_enc_key,
    input logic                        seq_km_dec_rd,
    input logic         [   SlotW-1:0] seq_km_dec_slot,
    input key_rsp_t                    km_seq_dec_key,
    input logic                        twk_km_rd,
    input logic         [   SlotW-1:0] twk_km_slot,
    input key_rsp_t                    km_twk_key,
    input slot_state_t  [NumSlots-1:0] slot_state_q,
    input logic                        zero_take,
    input logic                        load_take,
    input load_result_e                start_refusal,
    input logic                        engine_start,
    input logic         [   SlotW-1:0] ld_slot_q,
    input logic                        load_commit,
    input logic                        load_write,
    input logic                        zero_write,
    input logic                        row_write,
    input logic         [SlotIdxW-1:0] row_addr,
    input logic                        engine_idle,
    input logic                        engine_empty
);

  localparam int ZeroizeLimit = 96;
  localparam int AgeW = $clog2(ZeroizeLimit + 2);

  function automatic logic slot_valid(input slot_state_t [NumSlots-1:0] states,
                                      input logic [SlotW-1:0] slot);
    slot_valid = (32'(slot) < NumSlots) && states[slot[SlotIdxW-1:0]].valid;
  endfunction

  // Previous cycle
  // Shadow flops stand in for $past here, because the history of $past is
  // not kept while the property is disabled by reset.
  slot_state_t [NumSlots-1:0] slot_state_prev_q;
  logic load_commit_prev_q;
  logic row_write_prev_q;
  logic [SlotIdxW-1:0] row_addr_prev_q;
  logic [SlotW-1:0] zero_slot_prev_q;
  logic start_allowed_prev_q;
  logic [WrappedMaxWords*32-1:0] wrapped_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_state_prev_q <= '0;
      load_commit_prev_q <= 1'b0;
      row_write_prev_q <= 1'b0;
      row_addr_prev_q <= '0;
      zero_slot_prev_q <= '0;
      start_allowed_prev_q <= 1'b0;
      wrapped_prev_q <= '0;
    end else begin
      slot_state_prev_q <= slot_state_q;
      load_commit_prev_q <= load_commit;
      row_write_prev_q <= row_write;
      row_addr_prev_q <= row_addr;
      zero_slot_prev_q <= reg_km_zero_slot;
      start_allowed_prev_q <= load_take && start_refusal == LoadNone;
      wrapped_prev_q <= reg_km_load_cmd.wrapped;
    end
  end

  // Registered engine start
  engine_start_matches_refusal :
  assert property (@(posedge clk) disable iff (!rst_n) engine_start == start_allowed_prev_q);

  engine_start_into_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    engine_start |-> 32'(ld_slot_q) < NumSlots && !slot_state_q[ld_slot_q[SlotIdxW-1:0]].valid
        && !slot_state_q[ld_slot_q[SlotIdxW-1:0]].closing);

  // The engine reads the wrapped words a cycle after the checks
  wrapped_held_into_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    engine_start |-> reg_km_load_cmd.wrapped == wrapped_prev_q);

  // Ready
  ready_stays_high :
  assert property (@(posedge clk) disable iff (!rst_n) km_reg_ready |=> km_reg_ready);

  no_zeroize_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !km_reg_ready |-> !zero_take);

  load_before_ready_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_km_load_start && !km_reg_load_busy && !km_reg_ready
    |=> km_reg_load_done && km_reg_load_result == LoadNotReady);

  // Read ports never present an invalid slot as valid
  enc_valid_only_for_valid_slot :
  assert property (@(posedge clk) disable iff (!rst_n) seq_km_enc_rd && !slot_valid(
      slot_state_q, seq_km_enc_slot
  ) |=> !km_seq_enc_key.valid);

  dec_valid_only_for_valid_slot :
  assert property (@(posedge clk) disable iff (!rst_n) seq_km_dec_rd && !slot_valid(
      slot_state_q, seq_km_dec_slot
  ) |=> !km_seq_dec_key.valid);

  twk_valid_only_for_valid_slot :
  assert property (@(posedge clk) disable iff (!rst_n) twk_km_rd && !slot_valid(
      slot_state_q, twk_km_slot
  ) |=> !km_twk_key.valid);

  enc_key_hidden :
  assert property (@(posedge clk) disable iff (!rst_n)
    !km_seq_enc_key.valid || km_seq_enc_key.closing |-> km_seq_enc_key.key == '0);

  dec_key_hidden :
  assert property (@(posedge clk) disable iff (!rst_n)
    !km_seq_dec_key.valid || km_seq_dec_key.closing |-> km_seq_dec_key.key == '0);

  twk_key_hidden :
  assert property (@(posedge clk) disable iff (!rst_n)
    !km_twk_key.valid || km_twk_key.closing |-> km_twk_key.key == '0);

  // Load handshake
  load_start_sets_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_km_load_start && !km_reg_load_busy |=> km_reg_load_busy);

  load_busy_without_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    !km_reg_load_busy && !reg_km_load_start |=> !km_reg_load_busy);

  load_busy_until_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    km_reg_load_busy && !km_reg_load_done |=> km_reg_load_busy);

  load_done_in_busy :
  assert property (@(posedge clk) disable iff (!rst_n) km_reg_load_done |-> km_reg_load_busy);

  load_done_ends_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    km_reg_load_done |=> !km_reg_load_busy && !km_reg_load_done);

  load_done_has_result :
  assert property (@(posedge clk) disable iff (!rst_n)
    km_reg_load_done |-> km_reg_load_result != LoadNone);

  load_result_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    !km_reg_load_busy && !reg_km_load_start |=> $stable(
      km_reg_load_result
  ));

  engine_empty_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) engine_idle |-> engine_empty);

  // Zeroize handshake and bound
  logic [AgeW-1:0] zero_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_age_q <= '0;
    end else if (zero_take) begin
      zero_age_q <= AgeW'(1);
    end else if (km_reg_zero_busy && zero_age_q <= AgeW'(ZeroizeLimit)) begin
      zero_age_q <= zero_age_q + AgeW'(1);
    end
  end

  zero_start_sets_busy :
  assert property (@(posedge clk) disable iff (!rst_n) zero_take |=> km_reg_zero_busy);

  zero_busy_without_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    !km_reg_zero_busy && !reg_km_zero_start |=> !km_reg_zero_busy);

  zero_busy_until_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    km_reg_zero_busy && !km_reg_zero_done |=> km_reg_zero_busy);

  zero_done_in_busy :
  assert property (@(posedge clk) disable iff (!rst_n) km_reg_zero_done |-> km_reg_zero_busy);

  zero_done_ends_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    km_reg_zero_done |=> !km_reg_zero_busy && !km_reg_zero_done);

  zero_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    km_reg_zero_busy |-> zero_age_q <= AgeW'(ZeroizeLimit));

  zero_waits_for_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
    zero_write |-> zero_age_q >= AgeW'(ZeroizeDrain));

  zero_marks_closing :
  assert property (@(posedge clk) disable iff (!rst_n)
    zero_take && 32'(reg_km_zero_slot) < NumSlots |=> slot_state_q[zero_slot_prev_q[SlotIdxW-1:0]].closing);

  // Slot rows and state
  one_row_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(load_write && zero_write));

  commit_writes_row :
  assert property (@(posedge clk) disable iff (!rst_n) load_commit |-> load_write);

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot
    valid_rises_with_row :
    assert property (@(posedge clk) disable iff (!rst_n)
      !slot_state_prev_q[s].valid && slot_state_q[s].valid
      |-> load_commit_prev_q && 32'(row_addr_prev_q) == s);

    gen_changes_with_row :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_state_prev_q[s].gen != slot_state_q[s].gen
      |-> row_write_prev_q && 32'(row_addr_prev_q) == s);

    no_commit_while_closing :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_state_q[s].closing |-> !(load_write && 32'(row_addr) == s));
  end

endmodule

bind sj_keymgr sj_keymgr_chk #(
    .NumSlots(NumSlots)
) u_keymgr_chk (
    .engine_idle(ld_state_q != LdRun && !abort_clear_q),
    .engine_empty(
        {u_unwrap.a_q,
         u_unwrap.r_q,
         u_unwrap.key_hi_q,
         u_unwrap.key_lo_q,
         u_unwrap.kek_first_q,
         u_unwrap.kek_second_q,
         u_unwrap.block_q,
         u_unwrap.sub_q,
         u_unwrap.subword_q} == '0),
    .*
);
