// Tweak generator testbench top. The first generator is wired as in the small
// build, to a real encrypt lane that also carries data blocks, as the
// sequencer's write lane does. A second one with the same parameters has a
// lane of its own, as in the large build, and runs beside it on the same
// inputs. Any difference in their outputs raises mismatch. Each has its own
// jump, placed beside it as in sj_top. The large build's generator waits no
// cycles for a write port bubble, so it cannot run in step with the first and
// is covered by the top-level tests of that build.
module sj_tweak_tb
  import sj_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [2:0]                req_valid,
    output logic [2:0]                req_ready,
    input  logic [2:0]                req_first,
    input  logic [2:0]                req_dir,
    input  logic [2:0][     CtxW-1:0] req_ctx,
    input  logic [2:0][      NsW-1:0] req_ns,
    input  logic [2:0][   EpochW-1:0] req_epoch,
    input  logic [2:0][    UnitW-1:0] req_unit,
    input  logic [2:0][BlockIdxW-1:0] req_block,
    input  logic [2:0]                req_fail,

    input  logic                  commit,
    input  logic                  cmd_disable,
    input  logic [       NsW-1:0] cmd_ns,
    input  logic                  stage_rotate,
    input  logic                  stage_limit44,
    input  logic [     SlotW-1:0] stage_base,
    input  logic [           3:0] stage_modulus_m1,
    input  logic [           5:0] stage_shift,
    input  logic [UnitBytesW-1:0] stage_unit_bytes,
    input  logic [     UnitW-1:0] stage_first,
    input  logic [     UnitW-1:0] stage_last,
    output logic                  busy,
    output logic                  done,
    output logic [           2:0] result,

    output logic             km_rd,
    output logic [SlotW-1:0] km_slot,
    input  logic             key_valid,
    input  logic             key_closing,
    input  logic             key_key256,
    input  logic [ GenW-1:0] key_gen,
    input  logic [ KeyW-1:0] key_value,

    input  logic              data_valid,
    input  logic [BlockW-1:0] data_block,
    output logic              lane_tweak,
    output logic              bubble,

    output logic [1:0]               tq_valid,
    input  logic [1:0]               tq_ready,
    output logic [1:0][  BlockW-1:0] tq_tweak,
    output logic [1:0][   SlotW-1:0] tq_slot,
    output logic [1:0][    GenW-1:0] tq_gen,
    output logic [1:0]               tq_key256,
    output logic [1:0]               tq_fail,
    output logic [1:0][ErrCodeW-1:0] tq_code,
    output logic [1:0][    CtxW-1:0] tq_ctx,
    output logic [1:0][   UnitW-1:0] tq_unit,

    output logic [       1:0] init_valid,
    input  logic [       1:0] init_ready,
    output logic [  CtxW-1:0] init_ctx,
    output logic [BlockW-1:0] init_tweak,
    output logic [ SlotW-1:0] init_slot,
    output logic [  GenW-1:0] init_gen,
    output logic              init_key256,
    output logic              init_failed,
    output logic [   NsW-1:0] init_ns,
    output logic [EpochW-1:0] init_epoch,
    output logic              setup_done,
    output logic [  CtxW-1:0] setup_ctx,

    output logic                err_valid,
    output logic [    CtxW-1:0] err_ctx,
    output logic [ErrCodeW-1:0] err_code,

    output logic mismatch
);

  localparam int NumSlots = 32;
  localparam int NumNs = 8;

  tweak_req_t [2:0] reqs;
  ns_stage_t        stage;
  key_rsp_t         key_rsp;

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      reqs[i].first = req_first[i];
      reqs[i].dir   = dir_e'(req_dir[i]);
      reqs[i].ctx   = req_ctx[i];
      reqs[i].ns    = req_ns[i];
      reqs[i].epoch = req_epoch[i];
      reqs[i].unit  = req_unit[i];
      reqs[i].block = req_block[i];
      reqs[i].fail  = req_fail[i];
    end
    stage.rotate = stage_rotate;
    stage.limit44 = stage_limit44;
    stage.base = stage_base;
    stage.modulus_m1 = stage_modulus_m1;
    stage.shift = stage_shift;
    stage.unit_bytes = stage_unit_bytes;
    stage.first_unit = stage_first;
    stage.last_unit = stage_last;
    key_rsp.key = key_value;
    key_rsp.valid = key_valid;
    key_rsp.closing = key_closing;
    key_rsp.key256 = key_key256;
    key_rsp.gen = key_gen;
  end

  // Both builds' generators, each with its own resolver
  logic           [       1:0]             gen_scope_valid;
  scope_req_t                              gen_scope_req       [2];
  logic           [       1:0]             gen_scope_rsp_valid;
  scope_rsp_t                              gen_scope_rsp       [2];
  logic           [       2:0]             gen_ready           [2];
  logic           [       1:0]             gen_km_rd;
  logic           [ SlotW-1:0]             gen_km_slot         [2];
  logic           [       1:0]             gen_lane_valid;
  logic           [BlockW-1:0]             gen_lane_block      [2];
  logic           [  KeyW-1:0]             gen_lane_key        [2];
  logic           [       1:0]             gen_lane_key256;
  logic           [       1:0]             gen_bubble;
  logic           [       1:0]             gen_tq_valid        [2];
  tweak_ent_t     [       1:0]             gen_tq              [2];
  logic           [       1:0]             gen_init_valid      [2];
  logic           [  CtxW-1:0]             gen_init_ctx        [2];
  tweak_rec_t                              gen_init_rec        [2];
  logic           [       1:0]             gen_setup_done;
  logic           [  CtxW-1:0]             gen_setup_ctx       [2];
  logic           [       1:0]             gen_err_valid;
  err_rpt_t                                gen_err             [2];
  logic           [       1:0]             gen_busy;
  logic           [       1:0]             gen_done;
  commit_result_e                          gen_result          [2];
  ns_entry_t                               gen_reg_entry       [2];
  ns_entry_t                               gen_ctx_entry       [2];
  logic           [ NumNs-1:0]             gen_seq_enable      [2];
  logic           [ NumNs-1:0][EpochW-1:0] gen_seq_epoch       [2];

  logic                                    lane_out_valid;
  logic           [BlockW-1:0]             lane_out_block;
  logic                                    lane_out_tag;
  logic           [       1:0]             gen_lane_out_valid;
  logic                                    unused_lane_tag;
  logic           [BlockW-1:0]             gen_lane_out_block  [2];

  for (genvar build = 0; build < 2; build++) begin : g_build
    sj_scope #(
        .NumSlots(NumSlots),
        .NumNs   (NumNs)
    ) u_scope (
        .clk              (clk),
        .rst_n            (rst_n),
        .reg_scope_commit (commit),
        .reg_scope_disable(cmd_disable),
        .reg_scope_ns     (cmd_ns),
        .reg_scope_stage  (stage),
        .scope_reg_busy   (gen_busy[build]),
        .scope_reg_done   (gen_done[build]),
        .scope_reg_result (gen_result[build]),
        .scope_reg_entry  (gen_reg_entry[build]),
        .ctx_scope_ns     ('0),
        .scope_ctx_entry  (gen_ctx_entry[build]),
        .scope_seq_enable (gen_seq_enable[build]),
        .scope_seq_epoch  (gen_seq_epoch[build]),
        .twk_scope_valid  (gen_scope_valid[build]),
        .twk_scope_req    (gen_scope_req[build]),
        .scope_twk_valid  (gen_scope_rsp_valid[build]),
        .scope_twk_rsp    (gen_scope_rsp[build])
    );

    localparam int JumpTagW = $bits(dir_e) + CtxW + SlotW + GenW + 1 + NsW + EpochW;

    logic                 twk_jump_valid;
    logic                 jump_twk_ready;
    logic [   BlockW-1:0] twk_jump_tweak;
    logic [BlockIdxW-1:0] twk_jump_block;
    logic [ JumpTagW-1:0] twk_jump_tag;
    logic                 jump_twk_valid;
    logic                 twk_jump_ready;
    logic [   BlockW-1:0] jump_twk_tweak;
    logic [ JumpTagW-1:0] jump_twk_tag;

    sj_tweak_gen #(
        .NumCtx   (64),
        .TweakSlot(1'b1)
    ) u_tweak_gen (
        .clk                (clk),
        .rst_n              (rst_n),
        .ctx_twk_req_valid  (req_valid),
        .twk_ctx_req_ready  (gen_ready[build]),
        .ctx_twk_req        (reqs),
        .twk_scope_valid    (gen_scope_valid[build]),
        .twk_scope_req      (gen_scope_req[build]),
        .scope_twk_valid    (gen_scope_rsp_valid[build]),
        .scope_twk_rsp      (gen_scope_rsp[build]),
        .twk_km_rd          (gen_km_rd[build]),
        .twk_km_slot        (gen_km_slot[build]),
        .km_twk_key         (key_rsp),
        .twk_seq_lane_valid (gen_lane_valid[build]),
        .twk_seq_lane_block (gen_lane_block[build]),
        .twk_seq_lane_key   (gen_lane_key[build]),
        .twk_seq_lane_key256(gen_lane_key256[build]),
        .seq_twk_lane_valid (gen_lane_out_valid[build]),
        .seq_twk_lane_block (gen_lane_out_block[build]),
        .twk_ing_bubble     (gen_bubble[build]),
        .twk_jump_valid     (twk_jump_valid),
        .jump_twk_ready     (jump_twk_ready),
        .twk_jump_tweak     (twk_jump_tweak),
        .twk_jump_block     (twk_jump_block),
        .twk_jump_tag       (twk_jump_tag),
        .jump_twk_valid     (jump_twk_valid),
        .twk_jump_ready     (twk_jump_ready),
        .jump_twk_tweak     (jump_twk_tweak),
        .jump_twk_tag       (jump_twk_tag),
        .twk_seq_tq_valid   (gen_tq_valid[build]),
        .seq_twk_tq_ready   (tq_ready),
        .twk_seq_tq         (gen_tq[build]),
        .twk_seq_init_valid (gen_init_valid[build]),
        .seq_twk_init_ready (init_ready),
        .twk_seq_init_ctx   (gen_init_ctx[build]),
        .twk_seq_init_rec   (gen_init_rec[build]),
        .twk_ctx_setup_done (gen_setup_done[build]),
        .twk_ctx_setup_ctx  (gen_setup_ctx[build]),
        .twk_reg_err_valid  (gen_err_valid[build]),
        .twk_reg_err        (gen_err[build])
    );

    sj_tweak_jump #(
        .TagW(JumpTagW)
    ) u_jump (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (twk_jump_valid),
        .in_ready (jump_twk_ready),
        .in_tweak (twk_jump_tweak),
        .in_block (twk_jump_block),
        .in_tag   (twk_jump_tag),
        .out_valid(jump_twk_valid),
        .out_ready(twk_jump_ready),
        .out_tweak(jump_twk_tweak),
        .out_tag  (jump_twk_tag)
    );
  end

  // The small build's generator shares the write lane, the large build's has
  // a lane of its own
  assign gen_lane_out_valid[0] = lane_out_valid && lane_out_tag;
  assign gen_lane_out_block[0] = lane_out_block;

  sj_aes_lane #(
      .TagW   (1),
      .Decrypt(1'b0)
  ) u_tweak_lane (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (gen_lane_valid[1]),
      .in_block (gen_lane_block[1]),
      .in_key   (gen_lane_key[1]),
      .in_key256(gen_lane_key256[1]),
      .in_tag   (1'b0),
      .out_valid(gen_lane_out_valid[1]),
      .out_block(gen_lane_out_block[1]),
      .out_tag  (unused_lane_tag)
  );

  // Write lane shared with data, tweaks first
  sj_aes_lane #(
      .TagW   (1),
      .Decrypt(1'b0)
  ) u_write_lane (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (gen_lane_valid[0] || data_valid),
      .in_block (gen_lane_valid[0] ? gen_lane_block[0] : data_block),
      .in_key   (gen_lane_valid[0] ? gen_lane_key[0] : '0),
      .in_key256(gen_lane_valid[0] ? gen_lane_key256[0] : 1'b0),
      .in_tag   (gen_lane_valid[0]),
      .out_valid(lane_out_valid),
      .out_block(lane_out_block),
      .out_tag  (lane_out_tag)
  );

  assign lane_tweak = gen_lane_valid[0];
  assign bubble = gen_bubble[0];
  assign req_ready = gen_ready[0];
  assign busy = gen_busy[0];
  assign done = gen_done[0];
  assign result = gen_result[0];
  assign km_rd = gen_km_rd[0];
  assign km_slot = gen_km_slot[0];
  assign tq_valid = gen_tq_valid[0];
  assign init_valid = gen_init_valid[0];
  assign init_ctx = gen_init_ctx[0];
  assign init_tweak = gen_init_rec[0].tweak;
  assign init_slot = gen_init_rec[0].slot;
  assign init_gen = gen_init_rec[0].gen;
  assign init_key256 = gen_init_rec[0].key256;
  assign init_failed = gen_init_rec[0].failed;
  assign init_ns = gen_init_rec[0].ns;
  assign init_epoch = gen_init_rec[0].epoch;
  assign setup_done = gen_setup_done[0];
  assign setup_ctx = gen_setup_ctx[0];
  assign err_valid = gen_err_valid[0];
  assign err_ctx = gen_err[0].ctx;
  assign err_code = gen_err[0].code;

  always_comb begin
    for (int dir = 0; dir < 2; dir++) begin
      tq_tweak[dir] = gen_tq[0][dir].tweak;
      tq_slot[dir] = gen_tq[0][dir].slot;
      tq_gen[dir] = gen_tq[0][dir].gen;
      tq_key256[dir] = gen_tq[0][dir].key256;
      tq_fail[dir] = gen_tq[0][dir].fail;
      tq_code[dir] = gen_tq[0][dir].code;
      tq_ctx[dir] = gen_tq[0][dir].ctx;
      tq_unit[dir] = gen_tq[0][dir].unit;
    end
  end

  // The two builds must agree on everything the rest of the design sees
  always_comb begin
    mismatch = (gen_ready[0] != gen_ready[1]) || (gen_km_rd[0] != gen_km_rd[1]) ||
        (gen_km_rd[0] && gen_km_slot[0] != gen_km_slot[1]) ||
        (gen_tq_valid[0] != gen_tq_valid[1]) || (gen_init_valid[0] != gen_init_valid[1]) ||
        (gen_setup_done[0] != gen_setup_done[1]) || (gen_lane_valid[0] != gen_lane_valid[1]) ||
        (gen_bubble[0] != gen_bubble[1]) ||
        (gen_busy[0] != gen_busy[1]) || (gen_done[0] != gen_done[1]) ||
        (gen_err_valid[0] != gen_err_valid[1]) || (gen_err_valid[0] && gen_err[0] != gen_err[1]);
    for (int dir = 0; dir < 2; dir++) begin
      if (gen_tq_valid[0][dir] && gen_tq[0][dir] != gen_tq[1][dir]) begin
        mismatch = 1'b1;
      end
    end
    if (gen_init_valid[0] != '0 &&
        (gen_init_ctx[0] != gen_init_ctx[1] || gen_init_rec[0] != gen_init_rec[1])) begin
      mismatch = 1'b1;
    end
  end

endmodule
