// Key manager testbench top: flat ports for the harness and views of the slot rows
module sj_keymgr_tb
  import sj_pkg::*;
#(
    parameter  int NumSlots = 32,
    localparam int SlotIdxW = (NumSlots > 1) ? $clog2(NumSlots) : 1
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic [              KeyW-1:0] rot_kek,
    input  logic                          rot_kek_valid,
    input  logic                          load_start,
    input  logic [             SlotW-1:0] load_slot,
    input  logic                          load_key256,
    input  logic [                   6:0] load_bytes,
    input  logic [WrappedMaxWords*32-1:0] load_wrapped,
    output logic                          load_busy,
    output logic                          load_done,
    output logic [                   3:0] load_result,
    input  logic                          zero_start,
    input  logic [             SlotW-1:0] zero_slot,
    output logic                          zero_busy,
    output logic                          zero_done,
    output logic                          ready,
    input  logic [             SlotW-1:0] sel,
    output logic [                   2:0] sel_flags,
    output logic [              GenW-1:0] sel_gen,
    input  logic                          enc_rd,
    input  logic [             SlotW-1:0] enc_slot,
    output logic [              KeyW-1:0] enc_key,
    output logic [                   2:0] enc_flags,
    output logic [              GenW-1:0] enc_gen,
    input  logic                          dec_rd,
    input  logic [             SlotW-1:0] dec_slot,
    output logic [              KeyW-1:0] dec_key,
    output logic [                   2:0] dec_flags,
    output logic [              GenW-1:0] dec_gen,
    input  logic                          twk_rd,
    input  logic [             SlotW-1:0] twk_slot,
    output logic [              KeyW-1:0] twk_key,
    output logic [                   2:0] twk_flags,
    output logic [              GenW-1:0] twk_gen,
    input  logic [          SlotIdxW-1:0] peek_row,
    output logic [              KeyW-1:0] peek_k,
    output logic [              KeyW-1:0] peek_t,
    output logic [              KeyW-1:0] peek_rev,
    output logic [                   2:0] peek_flags,
    output logic [              GenW-1:0] peek_gen,
    output logic                          engine_empty,
    output logic [              KeyW-1:0] ram_out_k,
    output logic [              KeyW-1:0] ram_out_t,
    output logic [              KeyW-1:0] ram_out_rev,
    input  logic                          lane_in_valid,
    input  logic [            BlockW-1:0] lane_in_block,
    input  logic [                   7:0] lane_in_tag,
    output logic                          lane_out_valid,
    output logic [            BlockW-1:0] lane_out_block,
    output logic [                   7:0] lane_out_tag
);

  load_cmd_t load_cmd;
  load_result_e result;
  slot_state_t state;
  key_rsp_t enc_rsp;
  key_rsp_t dec_rsp;
  key_rsp_t twk_rsp;

  assign load_cmd.slot = load_slot;
  assign load_cmd.key256 = load_key256;
  assign load_cmd.wrapped_bytes = load_bytes;
  assign load_cmd.wrapped = load_wrapped;

  sj_keymgr #(
      .NumSlots(NumSlots)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .rot_kek           (rot_kek),
      .rot_kek_valid     (rot_kek_valid),
      .reg_km_load_start (load_start),
      .reg_km_load_cmd   (load_cmd),
      .km_reg_load_busy  (load_busy),
      .km_reg_load_done  (load_done),
      .km_reg_load_result(result),
      .reg_km_zero_start (zero_start),
      .reg_km_zero_slot  (zero_slot),
      .km_reg_zero_busy  (zero_busy),
      .km_reg_zero_done  (zero_done),
      .km_reg_ready      (ready),
      .reg_km_sel        (sel),
      .km_reg_state      (state),
      .seq_km_enc_rd     (enc_rd),
      .seq_km_enc_slot   (enc_slot),
      .km_seq_enc_key    (enc_rsp),
      .seq_km_dec_rd     (dec_rd),
      .seq_km_dec_slot   (dec_slot),
      .km_seq_dec_key    (dec_rsp),
      .twk_km_rd         (twk_rd),
      .twk_km_slot       (twk_slot),
      .km_twk_key        (twk_rsp)
  );

  assign load_result = result;

  // Flags are {valid, closing, key256}
  assign sel_flags = {state.valid, state.closing, state.key256};
  assign sel_gen = state.gen;
  assign enc_key = enc_rsp.key;
  assign enc_flags = {enc_rsp.valid, enc_rsp.closing, enc_rsp.key256};
  assign enc_gen = enc_rsp.gen;
  assign dec_key = dec_rsp.key;
  assign dec_flags = {dec_rsp.valid, dec_rsp.closing, dec_rsp.key256};
  assign dec_gen = dec_rsp.gen;
  assign twk_key = twk_rsp.key;
  assign twk_flags = {twk_rsp.valid, twk_rsp.closing, twk_rsp.key256};
  assign twk_gen = twk_rsp.gen;

  // Decrypt lane on the reverse-material port
  sj_aes_lane #(
      .TagW   (8),
      .Decrypt(1'b1)
  ) u_dec_lane (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lane_in_valid),
      .in_block (lane_in_block),
      .in_key   (dec_rsp.key),
      .in_key256(dec_rsp.key256),
      .in_tag   (lane_in_tag),
      .out_valid(lane_out_valid),
      .out_block(lane_out_block),
      .out_tag  (lane_out_tag)
  );

  // Views of state that no port shows
  assign peek_k = u_dut.u_port_enc.u_ram.mem_q[peek_row];
  assign peek_t = u_dut.u_port_twk.u_ram.mem_q[peek_row];
  assign peek_rev = u_dut.u_port_dec.u_ram.mem_q[peek_row];
  assign peek_flags = {
    u_dut.slot_state_q[peek_row].valid,
    u_dut.slot_state_q[peek_row].closing,
    u_dut.slot_state_q[peek_row].key256
  };
  assign peek_gen = u_dut.slot_state_q[peek_row].gen;
  assign ram_out_k = u_dut.u_port_enc.u_ram.rd_data;
  assign ram_out_t = u_dut.u_port_twk.u_ram.rd_data;
  assign ram_out_rev = u_dut.u_port_dec.u_ram.rd_data;
  assign engine_empty = {u_dut.u_unwrap.a_q,
                         u_dut.u_unwrap.r_q,
                         u_dut.u_unwrap.key_hi_q,
                         u_dut.u_unwrap.key_lo_q,
                         u_dut.u_unwrap.kek_first_q,
                         u_dut.u_unwrap.kek_second_q,
                         u_dut.u_unwrap.block_q,
                         u_dut.u_unwrap.sub_q,
                         u_dut.u_unwrap.subword_q} == '0;

endmodule
