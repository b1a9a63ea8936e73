// Storsjon-ICE inline XTS-AES engine. The write direction encrypts and the
// read direction decrypts, each as an in-order pipeline from ingress to
// egress. Key slots, namespaces, scopes and the tweak generator are shared.
module sj_top
  import sj_pkg::*;
#(
    parameter int Lanes = 1,
    parameter int NumSlots = 32,
    parameter int NumCtx = 64,
    parameter int NumNs = 8,
    localparam int BeatW = Lanes * BlockW
) (
    input logic clk,
    input logic rst_n,

    // Encrypt ingress
    input  logic                   enc_in_tvalid,
    output logic                   enc_in_tready,
    input  logic [      BeatW-1:0] enc_in_tdata,
    input  logic                   enc_in_tlast,
    input  logic [       CtxW-1:0] enc_in_tuser_ctx,
    input  logic [ChunkBytesW-1:0] enc_in_tuser_bytes,

    // Encrypt egress
    output logic                   enc_out_tvalid,
    input  logic                   enc_out_tready,
    output logic [      BeatW-1:0] enc_out_tdata,
    output logic                   enc_out_tlast,
    output logic [       CtxW-1:0] enc_out_tuser_ctx,
    output logic [ChunkBytesW-1:0] enc_out_tuser_bytes,
    output logic                   enc_out_tuser_error,
    output logic                   enc_out_tuser_io_end,

    // Decrypt ingress
    input  logic                   dec_in_tvalid,
    output logic                   dec_in_tready,
    input  logic [      BeatW-1:0] dec_in_tdata,
    input  logic                   dec_in_tlast,
    input  logic [       CtxW-1:0] dec_in_tuser_ctx,
    input  logic [ChunkBytesW-1:0] dec_in_tuser_bytes,

    // Decrypt egress
    output logic                   dec_out_tvalid,
    input  logic                   dec_out_tready,
    output logic [      BeatW-1:0] dec_out_tdata,
    output logic                   dec_out_tlast,
    output logic [       CtxW-1:0] dec_out_tuser_ctx,
    output logic [ChunkBytesW-1:0] dec_out_tuser_bytes,
    output logic                   dec_out_tuser_error,
    output logic                   dec_out_tuser_io_end,

    // Descriptors
    input  logic                 desc_valid,
    output logic                 desc_ready,
    input  logic [     CtxW-1:0] desc_ctx,
    input  logic [      NsW-1:0] desc_ns,
    input  logic                 desc_dir,
    input  logic [    UnitW-1:0] desc_unit,
    input  logic [BlockIdxW-1:0] desc_block,
    input  logic [ IoBytesW-1:0] desc_bytes,

    // APB4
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

    // Root of trust
    input logic [KeyW-1:0] rot_kek,
    input logic            rot_kek_valid,

    // Interrupt
    output logic irq
);

  localparam int CreditW = $clog2(Lanes + 1);
  localparam int NumErrSrc = 8;
  localparam int JumpTagW = $bits(dir_e) + CtxW + SlotW + GenW + 1 + NsW + EpochW;

  // Ingress
  logic           [          1:0]                  ing_ctx_hdr_valid;
  logic           [          1:0]                  ctx_ing_hdr_ready;
  chunk_hdr_t     [          1:0]                  ing_ctx_hdr;
  logic           [          1:0]                  ctx_ing_seg_offer;
  logic           [          1:0]                  ctx_ing_seg_hdr_wait;
  logic           [          1:0]                  ctx_ing_seg_valid;
  logic           [          1:0]                  ing_ctx_seg_ready;
  seg_t           [          1:0]                  ctx_ing_seg;
  logic           [          1:0]                  ing_seq_valid;
  logic           [          1:0]                  seq_ing_ready;
  group_t         [          1:0]                  ing_seq_group;
  logic           [          1:0][      Lanes-1:0] ing_seq_lane_valid;
  piece_t         [          1:0][      Lanes-1:0] ing_seq_piece;
  logic           [          1:0]                  ing_reg_err_valid;
  err_rpt_t       [          1:0]                  ing_reg_err;

  // Context table
  logic           [          1:0]                  ctx_eg_hdr_valid;
  logic           [          1:0]                  eg_ctx_hdr_ready;
  eg_hdr_t        [          1:0]                  ctx_eg_hdr;
  logic           [          2:0]                  ctx_twk_req_valid;
  logic           [          2:0]                  twk_ctx_req_ready;
  tweak_req_t     [          2:0]                  ctx_twk_req;
  logic                                            twk_ctx_setup_done;
  logic           [     CtxW-1:0]                  twk_ctx_setup_ctx;
  logic           [          1:0]                  eg_ctx_free_valid;
  logic           [          1:0][       CtxW-1:0] eg_ctx_free_ctx;
  logic           [      NsW-1:0]                  ctx_scope_ns;
  ns_entry_t                                       scope_ctx_entry;
  logic           [     CtxW-1:0]                  reg_ctx_sel;
  logic                                            ctx_reg_busy;
  logic                                            ctx_reg_dir;
  logic                                            ctx_reg_pending;
  logic                                            ctx_reg_refuse_valid;
  refuse_e                                         ctx_reg_refuse_cause;
  logic           [     CtxW-1:0]                  ctx_reg_refuse_ctx;
  logic           [          2:0]                  ctx_reg_err_valid;
  err_rpt_t       [          2:0]                  ctx_reg_err;
  desc_t                                           desc;

  // Scope resolver
  logic                                            reg_scope_commit;
  logic                                            reg_scope_disable;
  logic           [      NsW-1:0]                  reg_scope_ns;
  ns_stage_t                                       reg_scope_stage;
  logic                                            scope_reg_busy;
  logic                                            scope_reg_done;
  commit_result_e                                  scope_reg_result;
  ns_entry_t                                       scope_reg_entry;
  logic           [    NumNs-1:0]                  scope_seq_enable;
  logic           [    NumNs-1:0][     EpochW-1:0] scope_seq_epoch;
  logic                                            twk_scope_valid;
  scope_req_t                                      twk_scope_req;
  logic                                            scope_twk_valid;
  scope_rsp_t                                      scope_twk_rsp;

  // Tweak generator
  logic                                            twk_km_rd;
  logic           [    SlotW-1:0]                  twk_km_slot;
  key_rsp_t                                        km_twk_key;
  logic                                            twk_seq_lane_valid;
  logic           [   BlockW-1:0]                  twk_seq_lane_block;
  logic           [     KeyW-1:0]                  twk_seq_lane_key;
  logic                                            twk_seq_lane_key256;
  logic                                            seq_twk_lane_valid;
  logic           [   BlockW-1:0]                  seq_twk_lane_block;
  logic                                            twk_ing_bubble;
  logic                                            twk_jump_valid;
  logic                                            jump_twk_ready;
  logic           [   BlockW-1:0]                  twk_jump_tweak;
  logic           [BlockIdxW-1:0]                  twk_jump_block;
  logic           [ JumpTagW-1:0]                  twk_jump_tag;
  logic                                            jump_twk_valid;
  logic                                            twk_jump_ready;
  logic           [   BlockW-1:0]                  jump_twk_tweak;
  logic           [ JumpTagW-1:0]                  jump_twk_tag;
  logic           [          1:0]                  twk_seq_tq_valid;
  logic           [          1:0]                  seq_twk_tq_ready;
  tweak_ent_t     [          1:0]                  twk_seq_tq;
  logic           [          1:0]                  twk_seq_init_valid;
  logic           [          1:0]                  seq_twk_init_ready;
  logic           [     CtxW-1:0]                  twk_seq_init_ctx;
  tweak_rec_t                                      twk_seq_init_rec;

  // Sequencers and egress
  logic           [          1:0]                  seq_km_rd;
  logic           [          1:0][      SlotW-1:0] seq_km_slot;
  key_rsp_t       [          1:0]                  km_seq_key;
  logic           [          1:0][      Lanes-1:0] seq_cts_valid;
  seq_piece_t     [          1:0][      Lanes-1:0] seq_cts_piece;
  logic           [          1:0]                  cts_seq_recomb_valid;
  logic           [          1:0]                  seq_cts_recomb_ready;
  logic           [          1:0][     BlockW-1:0] cts_seq_recomb_block;
  logic           [          1:0]                  cts_seq_recomb_fail;
  logic           [          1:0]                  cts_seq_credit;
  logic           [          1:0]                  cts_eg_valid;
  out_piece_t     [          1:0]                  cts_eg_piece;
  logic           [          1:0][    CreditW-1:0] eg_seq_credit;
  logic                                            twk_reg_err_valid;
  err_rpt_t                                        twk_reg_err;
  logic           [          1:0]                  seq_reg_err_valid;
  err_rpt_t       [          1:0]                  seq_reg_err;

  // Key manager
  logic                                            reg_km_load_start;
  load_cmd_t                                       reg_km_load_cmd;
  logic                                            km_reg_load_busy;
  logic                                            km_reg_load_done;
  load_result_e                                    km_reg_load_result;
  logic                                            reg_km_zero_start;
  logic           [    SlotW-1:0]                  reg_km_zero_slot;
  logic                                            km_reg_zero_busy;
  logic                                            km_reg_zero_done;
  logic                                            km_reg_ready;
  logic           [    SlotW-1:0]                  reg_km_sel;
  slot_state_t                                     km_reg_state;

  // Error reports
  logic           [NumErrSrc-1:0]                  err_valid;
  err_rpt_t       [NumErrSrc-1:0]                  err_rpt;

  // Per-direction port bundles
  logic           [          1:0]                  in_tvalid;
  logic           [          1:0]                  in_tready;
  logic           [          1:0][      BeatW-1:0] in_tdata;
  logic           [          1:0]                  in_tlast;
  logic           [          1:0][       CtxW-1:0] in_tuser_ctx;
  logic           [          1:0][ChunkBytesW-1:0] in_tuser_bytes;
  logic           [          1:0]                  out_tvalid;
  logic           [          1:0]                  out_tready;
  logic           [          1:0][      BeatW-1:0] out_tdata;
  logic           [          1:0]                  out_tlast;
  logic           [          1:0][       CtxW-1:0] out_tuser_ctx;
  logic           [          1:0][ChunkBytesW-1:0] out_tuser_bytes;
  logic           [          1:0]                  out_tuser_error;
  logic           [          1:0]                  out_tuser_io_end;

  assign in_tvalid = {dec_in_tvalid, enc_in_tvalid};
  assign in_tdata = {dec_in_tdata, enc_in_tdata};
  assign in_tlast = {dec_in_tlast, enc_in_tlast};
  assign in_tuser_ctx = {dec_in_tuser_ctx, enc_in_tuser_ctx};
  assign in_tuser_bytes = {dec_in_tuser_bytes, enc_in_tuser_bytes};
  assign enc_in_tready = in_tready[DirEnc];
  assign dec_in_tready = in_tready[DirDec];

  assign out_tready = {dec_out_tready, enc_out_tready};
  assign enc_out_tvalid = out_tvalid[DirEnc];
  assign enc_out_tdata = out_tdata[DirEnc];
  assign enc_out_tlast = out_tlast[DirEnc];
  assign enc_out_tuser_ctx = out_tuser_ctx[DirEnc];
  assign enc_out_tuser_bytes = out_tuser_bytes[DirEnc];
  assign enc_out_tuser_error = out_tuser_error[DirEnc];
  assign enc_out_tuser_io_end = out_tuser_io_end[DirEnc];
  assign dec_out_tvalid = out_tvalid[DirDec];
  assign dec_out_tdata = out_tdata[DirDec];
  assign dec_out_tlast = out_tlast[DirDec];
  assign dec_out_tuser_ctx = out_tuser_ctx[DirDec];
  assign dec_out_tuser_bytes = out_tuser_bytes[DirDec];
  assign dec_out_tuser_error = out_tuser_error[DirDec];
  assign dec_out_tuser_io_end = out_tuser_io_end[DirDec];

  assign desc.ctx = desc_ctx;
  assign desc.ns = desc_ns;
  assign desc.dir = dir_e'(desc_dir);
  assign desc.unit = desc_unit;
  assign desc.block = desc_block;
  assign desc.bytes = desc_bytes;

  assign err_valid = {twk_reg_err_valid, seq_reg_err_valid, ing_reg_err_valid, ctx_reg_err_valid};
  assign err_rpt = {twk_reg_err, seq_reg_err, ing_reg_err, ctx_reg_err};

  // Data path, one per direction
  for (genvar dir = 0; dir < 2; dir++) begin : g_dir
    logic      [Lanes-1:0]             seq_lane_valid;
    logic      [Lanes-1:0][BlockW-1:0] seq_lane_block;
    logic      [Lanes-1:0]             seq_lane_key256;
    lane_tag_t [Lanes-1:0]             seq_lane_tag;
    logic      [Lanes-1:0]             lane_in_valid;
    logic      [Lanes-1:0][BlockW-1:0] lane_in_block;
    logic      [Lanes-1:0][  KeyW-1:0] lane_in_key;
    logic      [Lanes-1:0]             lane_in_key256;
    lane_tag_t [Lanes-1:0]             lane_in_tag;
    logic      [Lanes-1:0]             lane_seq_valid;
    logic      [Lanes-1:0][BlockW-1:0] lane_seq_block;
    lane_tag_t [Lanes-1:0]             lane_seq_tag;

    // The small build's write direction gives lane 0 slots to the tweak
    // generator, in bubbles that its ingress port makes
    localparam bit TweakSlot = (Lanes == 1) && (dir == DirEnc);

    sj_ingress #(
        .Lanes    (Lanes),
        .NumCtx   (NumCtx),
        .TweakSlot(TweakSlot)
    ) u_ingress (
        .clk               (clk),
        .rst_n             (rst_n),
        .s_tvalid          (in_tvalid[dir]),
        .s_tready          (in_tready[dir]),
        .s_tdata           (in_tdata[dir]),
        .s_tlast           (in_tlast[dir]),
        .s_tuser_ctx       (in_tuser_ctx[dir]),
        .s_tuser_bytes     (in_tuser_bytes[dir]),
        .twk_ing_bubble    (twk_ing_bubble),
        .ing_ctx_hdr_valid (ing_ctx_hdr_valid[dir]),
        .ctx_ing_hdr_ready (ctx_ing_hdr_ready[dir]),
        .ing_ctx_hdr       (ing_ctx_hdr[dir]),
        .ctx_ing_seg_valid (ctx_ing_seg_valid[dir]),
        .ing_ctx_seg_ready (ing_ctx_seg_ready[dir]),
        .ctx_ing_seg       (ctx_ing_seg[dir]),
        .ing_seq_valid     (ing_seq_valid[dir]),
        .seq_ing_ready     (seq_ing_ready[dir]),
        .ing_seq_group     (ing_seq_group[dir]),
        .ing_seq_lane_valid(ing_seq_lane_valid[dir]),
        .ing_seq_piece     (ing_seq_piece[dir]),
        .ing_reg_err_valid (ing_reg_err_valid[dir]),
        .ing_reg_err       (ing_reg_err[dir])
    );

    sj_xts_seq #(
        .Lanes    (Lanes),
        .NumCtx   (NumCtx),
        .NumNs    (NumNs),
        .Decrypt  (dir == DirDec),
        .TweakSlot(TweakSlot)
    ) u_seq (
        .clk                 (clk),
        .rst_n               (rst_n),
        .ing_seq_valid       (ing_seq_valid[dir]),
        .seq_ing_ready       (seq_ing_ready[dir]),
        .ing_seq_group       (ing_seq_group[dir]),
        .ing_seq_lane_valid  (ing_seq_lane_valid[dir]),
        .ing_seq_piece       (ing_seq_piece[dir]),
        .twk_seq_tq_valid    (twk_seq_tq_valid[dir]),
        .seq_twk_tq_ready    (seq_twk_tq_ready[dir]),
        .twk_seq_tq          (twk_seq_tq[dir]),
        .twk_seq_init_valid  (twk_seq_init_valid[dir]),
        .seq_twk_init_ready  (seq_twk_init_ready[dir]),
        .twk_seq_init_ctx    (twk_seq_init_ctx),
        .twk_seq_init_rec    (twk_seq_init_rec),
        .seq_km_rd           (seq_km_rd[dir]),
        .seq_km_slot         (seq_km_slot[dir]),
        .km_seq_key          (km_seq_key[dir]),
        .scope_seq_enable    (scope_seq_enable),
        .scope_seq_epoch     (scope_seq_epoch),
        .twk_seq_lane_valid  (TweakSlot && twk_seq_lane_valid),
        .twk_seq_bubble      (TweakSlot && twk_ing_bubble),
        .seq_lane_valid      (seq_lane_valid),
        .seq_lane_block      (seq_lane_block),
        .seq_lane_key256     (seq_lane_key256),
        .seq_lane_tag        (seq_lane_tag),
        .lane_seq_valid      (lane_seq_valid),
        .lane_seq_block      (lane_seq_block),
        .lane_seq_tag        (lane_seq_tag),
        .seq_cts_valid       (seq_cts_valid[dir]),
        .seq_cts_piece       (seq_cts_piece[dir]),
        .cts_seq_recomb_valid(cts_seq_recomb_valid[dir]),
        .seq_cts_recomb_ready(seq_cts_recomb_ready[dir]),
        .cts_seq_recomb_block(cts_seq_recomb_block[dir]),
        .cts_seq_recomb_fail (cts_seq_recomb_fail[dir]),
        .cts_seq_credit      (cts_seq_credit[dir]),
        .eg_seq_credit       (eg_seq_credit[dir]),
        .seq_reg_err_valid   (seq_reg_err_valid[dir]),
        .seq_reg_err         (seq_reg_err[dir])
    );

    // Lane inputs. Only this multiplexer sits between the units.
    sj_lane_feed #(
        .Lanes    (Lanes),
        .TweakSlot(TweakSlot)
    ) u_lane_feed (
        .seq_lane_valid (seq_lane_valid),
        .seq_lane_block (seq_lane_block),
        .seq_lane_key256(seq_lane_key256),
        .seq_lane_tag   (seq_lane_tag),
        .km_lane_key    (km_seq_key[dir].key),
        .twk_lane_valid (twk_seq_lane_valid),
        .twk_lane_block (twk_seq_lane_block),
        .twk_lane_key   (twk_seq_lane_key),
        .twk_lane_key256(twk_seq_lane_key256),
        .lane_in_valid  (lane_in_valid),
        .lane_in_block  (lane_in_block),
        .lane_in_key    (lane_in_key),
        .lane_in_key256 (lane_in_key256),
        .lane_in_tag    (lane_in_tag)
    );

    // Raw tweak encryptions go back to the generator
    if (TweakSlot) begin : g_tweak_return
      assign seq_twk_lane_valid = lane_seq_valid[0] && lane_seq_tag[0].tweak;
      assign seq_twk_lane_block = lane_seq_block[0];
    end

    // AES lanes of the direction
    for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
      sj_aes_lane #(
          .TagW   (LaneTagW),
          .Decrypt(dir == DirDec)
      ) u_lane (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (lane_in_valid[lane]),
          .in_block (lane_in_block[lane]),
          .in_key   (lane_in_key[lane]),
          .in_key256(lane_in_key256[lane]),
          .in_tag   (lane_in_tag[lane]),
          .out_valid(lane_seq_valid[lane]),
          .out_block(lane_seq_block[lane]),
          .out_tag  (lane_seq_tag[lane])
      );
    end

    sj_cts #(
        .Lanes (Lanes),
        .NumCtx(NumCtx)
    ) u_cts (
        .clk                 (clk),
        .rst_n               (rst_n),
        .seq_cts_valid       (seq_cts_valid[dir]),
        .seq_cts_piece       (seq_cts_piece[dir]),
        .cts_seq_recomb_valid(cts_seq_recomb_valid[dir]),
        .seq_cts_recomb_ready(seq_cts_recomb_ready[dir]),
        .cts_seq_recomb_block(cts_seq_recomb_block[dir]),
        .cts_seq_recomb_fail (cts_seq_recomb_fail[dir]),
        .cts_seq_credit      (cts_seq_credit[dir]),
        .cts_eg_valid        (cts_eg_valid[dir]),
        .cts_eg_piece        (cts_eg_piece[dir])
    );

    sj_egress #(
        .Lanes(Lanes)
    ) u_egress (
        .clk              (clk),
        .rst_n            (rst_n),
        .seq_eg_valid     (seq_cts_valid[dir]),
        .seq_eg_piece     (seq_cts_piece[dir]),
        .eg_seq_credit    (eg_seq_credit[dir]),
        .cts_eg_valid     (cts_eg_valid[dir]),
        .cts_eg_piece     (cts_eg_piece[dir]),
        .ctx_eg_hdr_valid (ctx_eg_hdr_valid[dir]),
        .eg_ctx_hdr_ready (eg_ctx_hdr_ready[dir]),
        .ctx_eg_hdr       (ctx_eg_hdr[dir]),
        .m_tvalid         (out_tvalid[dir]),
        .m_tready         (out_tready[dir]),
        .m_tdata          (out_tdata[dir]),
        .m_tlast          (out_tlast[dir]),
        .m_tuser_ctx      (out_tuser_ctx[dir]),
        .m_tuser_bytes    (out_tuser_bytes[dir]),
        .m_tuser_error    (out_tuser_error[dir]),
        .m_tuser_io_end   (out_tuser_io_end[dir]),
        .eg_ctx_free_valid(eg_ctx_free_valid[dir]),
        .eg_ctx_free_ctx  (eg_ctx_free_ctx[dir])
    );
  end

  // Tweak encryptions take a slot in the write lane in the small build and a
  // lane of their own in the large build
  if (Lanes > 1) begin : g_tweak_lane
    logic unused_tweak_lane_tag;

    sj_aes_lane #(
        .TagW   (1),
        .Decrypt(1'b0)
    ) u_tweak_lane (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (twk_seq_lane_valid),
        .in_block (twk_seq_lane_block),
        .in_key   (twk_seq_lane_key),
        .in_key256(twk_seq_lane_key256),
        .in_tag   (1'b0),
        .out_valid(seq_twk_lane_valid),
        .out_block(seq_twk_lane_block),
        .out_tag  (unused_tweak_lane_tag)
    );
  end

  // A segment that waits for its egress header goes in the cycle the header
  // is taken. The gate sits here, between the units, so that neither unit has
  // a path from an input port to an output port.
  assign ctx_ing_seg_valid = ctx_ing_seg_offer &
      (~ctx_ing_seg_hdr_wait | (ctx_eg_hdr_valid & eg_ctx_hdr_ready));

  sj_ctx #(
      .NumCtx(NumCtx),
      .NumNs (NumNs)
  ) u_ctx (
      .clk                 (clk),
      .rst_n               (rst_n),
      .desc_valid          (desc_valid),
      .desc_ready          (desc_ready),
      .desc                (desc),
      .ctx_scope_ns        (ctx_scope_ns),
      .scope_ctx_entry     (scope_ctx_entry),
      .ing_ctx_hdr_valid   (ing_ctx_hdr_valid),
      .ctx_ing_hdr_ready   (ctx_ing_hdr_ready),
      .ing_ctx_hdr         (ing_ctx_hdr),
      .ctx_ing_seg_offer   (ctx_ing_seg_offer),
      .ctx_ing_seg_hdr_wait(ctx_ing_seg_hdr_wait),
      .ing_ctx_seg_ready   (ing_ctx_seg_ready),
      .ctx_ing_seg         (ctx_ing_seg),
      .ctx_eg_hdr_valid    (ctx_eg_hdr_valid),
      .eg_ctx_hdr_ready    (eg_ctx_hdr_ready),
      .ctx_eg_hdr          (ctx_eg_hdr),
      .ctx_twk_req_valid   (ctx_twk_req_valid),
      .twk_ctx_req_ready   (twk_ctx_req_ready),
      .ctx_twk_req         (ctx_twk_req),
      .twk_ctx_setup_done  (twk_ctx_setup_done),
      .twk_ctx_setup_ctx   (twk_ctx_setup_ctx),
      .eg_ctx_free_valid   (eg_ctx_free_valid),
      .eg_ctx_free_ctx     (eg_ctx_free_ctx),
      .reg_ctx_sel         (reg_ctx_sel),
      .ctx_reg_busy        (ctx_reg_busy),
      .ctx_reg_dir         (ctx_reg_dir),
      .ctx_reg_pending     (ctx_reg_pending),
      .ctx_reg_refuse_valid(ctx_reg_refuse_valid),
      .ctx_reg_refuse_cause(ctx_reg_refuse_cause),
      .ctx_reg_refuse_ctx  (ctx_reg_refuse_ctx),
      .ctx_reg_err_valid   (ctx_reg_err_valid),
      .ctx_reg_err         (ctx_reg_err)
  );

  sj_scope #(
      .NumSlots(NumSlots),
      .NumNs   (NumNs)
  ) u_scope (
      .clk              (clk),
      .rst_n            (rst_n),
      .reg_scope_commit (reg_scope_commit),
      .reg_scope_disable(reg_scope_disable),
      .reg_scope_ns     (reg_scope_ns),
      .reg_scope_stage  (reg_scope_stage),
      .scope_reg_busy   (scope_reg_busy),
      .scope_reg_done   (scope_reg_done),
      .scope_reg_result (scope_reg_result),
      .scope_reg_entry  (scope_reg_entry),
      .ctx_scope_ns     (ctx_scope_ns),
      .scope_ctx_entry  (scope_ctx_entry),
      .scope_seq_enable (scope_seq_enable),
      .scope_seq_epoch  (scope_seq_epoch),
      .twk_scope_valid  (twk_scope_valid),
      .twk_scope_req    (twk_scope_req),
      .scope_twk_valid  (scope_twk_valid),
      .scope_twk_rsp    (scope_twk_rsp)
  );

  sj_tweak_gen #(
      .NumCtx   (NumCtx),
      .TweakSlot(Lanes == 1)
  ) u_tweak_gen (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctx_twk_req_valid  (ctx_twk_req_valid),
      .twk_ctx_req_ready  (twk_ctx_req_ready),
      .ctx_twk_req        (ctx_twk_req),
      .twk_scope_valid    (twk_scope_valid),
      .twk_scope_req      (twk_scope_req),
      .scope_twk_valid    (scope_twk_valid),
      .scope_twk_rsp      (scope_twk_rsp),
      .twk_km_rd          (twk_km_rd),
      .twk_km_slot        (twk_km_slot),
      .km_twk_key         (km_twk_key),
      .twk_seq_lane_valid (twk_seq_lane_valid),
      .twk_seq_lane_block (twk_seq_lane_block),
      .twk_seq_lane_key   (twk_seq_lane_key),
      .twk_seq_lane_key256(twk_seq_lane_key256),
      .seq_twk_lane_valid (seq_twk_lane_valid),
      .seq_twk_lane_block (seq_twk_lane_block),
      .twk_ing_bubble     (twk_ing_bubble),
      .twk_jump_valid     (twk_jump_valid),
      .jump_twk_ready     (jump_twk_ready),
      .twk_jump_tweak     (twk_jump_tweak),
      .twk_jump_block     (twk_jump_block),
      .twk_jump_tag       (twk_jump_tag),
      .jump_twk_valid     (jump_twk_valid),
      .twk_jump_ready     (twk_jump_ready),
      .jump_twk_tweak     (jump_twk_tweak),
      .jump_twk_tag       (jump_twk_tag),
      .twk_seq_tq_valid   (twk_seq_tq_valid),
      .seq_twk_tq_ready   (seq_twk_tq_ready),
      .twk_seq_tq         (twk_seq_tq),
      .twk_seq_init_valid (twk_seq_init_valid),
      .seq_twk_init_ready (seq_twk_init_ready),
      .twk_seq_init_ctx   (twk_seq_init_ctx),
      .twk_seq_init_rec   (twk_seq_init_rec),
      .twk_ctx_setup_done (twk_ctx_setup_done),
      .twk_ctx_setup_ctx  (twk_ctx_setup_ctx),
      .twk_reg_err_valid  (twk_reg_err_valid),
      .twk_reg_err        (twk_reg_err)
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

  sj_keymgr #(
      .NumSlots(NumSlots)
  ) u_keymgr (
      .clk               (clk),
      .rst_n             (rst_n),
      .rot_kek           (rot_kek),
      .rot_kek_valid     (rot_kek_valid),
      .reg_km_load_start (reg_km_load_start),
      .reg_km_load_cmd   (reg_km_load_cmd),
      .km_reg_load_busy  (km_reg_load_busy),
      .km_reg_load_done  (km_reg_load_done),
      .km_reg_load_result(km_reg_load_result),
      .reg_km_zero_start (reg_km_zero_start),
      .reg_km_zero_slot  (reg_km_zero_slot),
      .km_reg_zero_busy  (km_reg_zero_busy),
      .km_reg_zero_done  (km_reg_zero_done),
      .km_reg_ready      (km_reg_ready),
      .reg_km_sel        (reg_km_sel),
      .km_reg_state      (km_reg_state),
      .seq_km_enc_rd     (seq_km_rd[DirEnc]),
      .seq_km_enc_slot   (seq_km_slot[DirEnc]),
      .km_seq_enc_key    (km_seq_key[DirEnc]),
      .seq_km_dec_rd     (seq_km_rd[DirDec]),
      .seq_km_dec_slot   (seq_km_slot[DirDec]),
      .km_seq_dec_key    (km_seq_key[DirDec]),
      .twk_km_rd         (twk_km_rd),
      .twk_km_slot       (twk_km_slot),
      .km_twk_key        (km_twk_key)
  );

  sj_regs #(
      .Lanes    (Lanes),
      .NumSlots (NumSlots),
      .NumCtx   (NumCtx),
      .NumNs    (NumNs),
      .NumErrSrc(NumErrSrc)
  ) u_regs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .paddr               (paddr),
      .pwdata              (pwdata),
      .pstrb               (pstrb),
      .pprot               (pprot),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .rot_kek_valid       (rot_kek_valid),
      .irq                 (irq),
      .reg_scope_commit    (reg_scope_commit),
      .reg_scope_disable   (reg_scope_disable),
      .reg_scope_ns        (reg_scope_ns),
      .reg_scope_stage     (reg_scope_stage),
      .scope_reg_busy      (scope_reg_busy),
      .scope_reg_done      (scope_reg_done),
      .scope_reg_result    (scope_reg_result),
      .scope_reg_entry     (scope_reg_entry),
      .reg_km_load_start   (reg_km_load_start),
      .reg_km_load_cmd     (reg_km_load_cmd),
      .km_reg_load_busy    (km_reg_load_busy),
      .km_reg_load_done    (km_reg_load_done),
      .km_reg_load_result  (km_reg_load_result),
      .reg_km_zero_start   (reg_km_zero_start),
      .reg_km_zero_slot    (reg_km_zero_slot),
      .km_reg_zero_busy    (km_reg_zero_busy),
      .km_reg_zero_done    (km_reg_zero_done),
      .km_reg_ready        (km_reg_ready),
      .reg_km_sel          (reg_km_sel),
      .km_reg_state        (km_reg_state),
      .reg_ctx_sel         (reg_ctx_sel),
      .ctx_reg_busy        (ctx_reg_busy),
      .ctx_reg_dir         (ctx_reg_dir),
      .ctx_reg_pending     (ctx_reg_pending),
      .ctx_reg_refuse_valid(ctx_reg_refuse_valid),
      .ctx_reg_refuse_cause(ctx_reg_refuse_cause),
      .ctx_reg_refuse_ctx  (ctx_reg_refuse_ctx),
      .err_valid           (err_valid),
      .err_rpt             (err_rpt)
  );

endmodule
