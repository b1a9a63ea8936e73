// Two sequencers with the small and the large build's parameters and their
// lanes, wired as in sj_top, with every struct field brought out flat and
// indexed by instance
module tb_seq
  import sj_pkg::*;
#(
    parameter bit Decrypt = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input  logic [1:0]                             in_valid,
    output logic [1:0]                             in_ready,
    input  logic [1:0][ CtxW-1:0]                  grp_ctx,
    input  logic [1:0]                             grp_chunk_first,
    input  logic [1:0]                             grp_chunk_last,
    input  logic [1:0]                             grp_unit_begin,
    input  logic [1:0]                             grp_tq_pop,
    input  logic [1:0][UnitW-1:0]                  grp_unit,
    input  logic [1:0]                             grp_fail,
    input  logic [1:0]                             grp_idle,
    input  logic [1:0][      1:0]                  lane_valid,
    input  logic [1:0][      1:0][     BlockW-1:0] piece_data,
    input  logic [1:0][      1:0][PieceBytesW-1:0] piece_bytes,
    input  logic [1:0][      1:0]                  piece_fail,
    input  logic [1:0][      1:0]                  piece_hold,
    input  logic [1:0][      1:0]                  piece_tail,
    input  logic [1:0][      1:0]                  piece_out_last,

    input  logic [1:0]               tq_valid,
    output logic [1:0]               tq_ready,
    input  logic [1:0][  BlockW-1:0] tq_tweak,
    input  logic [1:0][   SlotW-1:0] tq_slot,
    input  logic [1:0][    GenW-1:0] tq_gen,
    input  logic [1:0]               tq_key256,
    input  logic [1:0]               tq_fail,
    input  logic [1:0][ErrCodeW-1:0] tq_code,
    input  logic [1:0][    CtxW-1:0] tq_ctx,
    input  logic [1:0][   UnitW-1:0] tq_unit,

    input  logic [1:0]             init_valid,
    output logic [1:0]             init_ready,
    input  logic [1:0][  CtxW-1:0] init_ctx,
    input  logic [1:0][BlockW-1:0] init_tweak,
    input  logic [1:0][ SlotW-1:0] init_slot,
    input  logic [1:0][  GenW-1:0] init_gen,
    input  logic [1:0]             init_key256,
    input  logic [1:0]             init_failed,
    input  logic [1:0][   NsW-1:0] init_ns,
    input  logic [1:0][EpochW-1:0] init_epoch,

    output logic [1:0]            km_rd,
    output logic [1:0][SlotW-1:0] km_slot,
    input  logic [1:0][ KeyW-1:0] key_data,
    input  logic [1:0]            key_valid,
    input  logic [1:0]            key_closing,
    input  logic [1:0]            key_key256,
    input  logic [1:0][ GenW-1:0] key_gen,

    input logic [1:0][31:0]             scope_enable,
    input logic [1:0][31:0][EpochW-1:0] scope_epoch,

    input  logic [1:0]             tl_valid,
    input  logic [1:0]             bubble,
    input  logic [1:0][BlockW-1:0] tl_block,
    input  logic [1:0][  KeyW-1:0] tl_key,
    input  logic [1:0]             tl_key256,
    output logic [1:0]             tlo_valid,
    output logic [1:0][BlockW-1:0] tlo_block,

    output logic [1:0][1:0]                  eg_valid,
    output logic [1:0][1:0][     BlockW-1:0] eg_data,
    output logic [1:0][1:0][PieceBytesW-1:0] eg_bytes,
    output logic [1:0][1:0][       CtxW-1:0] eg_ctx,
    output logic [1:0][1:0]                  eg_fail,
    output logic [1:0][1:0]                  eg_chunk_last,
    output logic [1:0][1:0]                  eg_hold,
    output logic [1:0][1:0]                  eg_tail,
    output logic [1:0][1:0]                  eg_recomb,
    input  logic [1:0][1:0]                  credit,

    input  logic [1:0]             recomb_valid,
    output logic [1:0]             recomb_ready,
    input  logic [1:0][BlockW-1:0] recomb_block,
    input  logic [1:0]             recomb_fail,
    input  logic [1:0]             cts_credit,

    output logic [1:0]               err_valid,
    output logic [1:0][    CtxW-1:0] err_ctx,
    output logic [1:0][ErrCodeW-1:0] err_code,

    // Where a group and a recombined block leave their skids for the lanes
    output logic [1:0] group_take,
    output logic [1:0] recomb_plan,
    output logic [1:0] recomb_take
);

  for (genvar dut = 0; dut < 2; dut++) begin : g_dut
    localparam int Lanes = dut + 1;
    localparam int NumCtx = (dut == 0) ? 64 : 256;
    localparam int NumNs = (dut == 0) ? 8 : 32;
    localparam int CreditW = $clog2(Lanes + 1);

    group_t group;
    piece_t [Lanes-1:0] piece;
    tweak_ent_t entry;
    tweak_rec_t init_rec;
    key_rsp_t key;
    logic [Lanes-1:0] seq_eg_valid;
    seq_piece_t [Lanes-1:0] seq_eg_piece;
    logic seq_err_valid;
    err_rpt_t err;
    logic [Lanes-1:0] seq_lane_valid;
    logic [Lanes-1:0][BlockW-1:0] seq_lane_block;
    logic [Lanes-1:0] seq_lane_key256;
    lane_tag_t [Lanes-1:0] seq_lane_tag;
    logic [Lanes-1:0] lane_in_valid;
    logic [Lanes-1:0][BlockW-1:0] lane_in_block;
    logic [Lanes-1:0][KeyW-1:0] lane_in_key;
    logic [Lanes-1:0] lane_in_key256;
    lane_tag_t [Lanes-1:0] lane_in_tag;
    logic [Lanes-1:0] lane_seq_valid;
    logic [Lanes-1:0][BlockW-1:0] lane_seq_block;
    lane_tag_t [Lanes-1:0] lane_seq_tag;

    assign group.ctx = grp_ctx[dut];
    assign group.chunk_first = grp_chunk_first[dut];
    assign group.chunk_last = grp_chunk_last[dut];
    assign group.unit_begin = grp_unit_begin[dut];
    assign group.tq_pop = grp_tq_pop[dut];
    assign group.unit = grp_unit[dut];
    assign group.fail = grp_fail[dut];
    assign group.idle = grp_idle[dut];

    for (genvar lane = 0; lane < Lanes; lane++) begin : g_piece
      assign piece[lane].data = piece_data[dut][lane];
      assign piece[lane].bytes = piece_bytes[dut][lane];
      assign piece[lane].fail = piece_fail[dut][lane];
      assign piece[lane].hold = piece_hold[dut][lane];
      assign piece[lane].tail = piece_tail[dut][lane];
      assign piece[lane].out_last = piece_out_last[dut][lane];
      assign eg_valid[dut][lane] = seq_eg_valid[lane];
      assign eg_data[dut][lane] = seq_eg_piece[lane].data;
      assign eg_bytes[dut][lane] = seq_eg_piece[lane].bytes;
      assign eg_ctx[dut][lane] = seq_eg_piece[lane].ctx;
      assign eg_fail[dut][lane] = seq_eg_piece[lane].fail;
      assign eg_chunk_last[dut][lane] = seq_eg_piece[lane].chunk_last;
      assign eg_hold[dut][lane] = seq_eg_piece[lane].hold;
      assign eg_tail[dut][lane] = seq_eg_piece[lane].tail;
      assign eg_recomb[dut][lane] = seq_eg_piece[lane].recomb;
    end

    for (genvar lane = Lanes; lane < 2; lane++) begin : g_absent
      assign eg_valid[dut][lane] = 1'b0;
      assign eg_data[dut][lane] = '0;
      assign eg_bytes[dut][lane] = '0;
      assign eg_ctx[dut][lane] = '0;
      assign eg_fail[dut][lane] = 1'b0;
      assign eg_chunk_last[dut][lane] = 1'b0;
      assign eg_hold[dut][lane] = 1'b0;
      assign eg_tail[dut][lane] = 1'b0;
      assign eg_recomb[dut][lane] = 1'b0;
    end

    assign entry.tweak = tq_tweak[dut];
    assign entry.slot = tq_slot[dut];
    assign entry.gen = tq_gen[dut];
    assign entry.key256 = tq_key256[dut];
    assign entry.fail = tq_fail[dut];
    assign entry.code = tq_code[dut];
    assign entry.ctx = tq_ctx[dut];
    assign entry.unit = tq_unit[dut];

    assign init_rec.tweak = init_tweak[dut];
    assign init_rec.slot = init_slot[dut];
    assign init_rec.gen = init_gen[dut];
    assign init_rec.key256 = init_key256[dut];
    assign init_rec.failed = init_failed[dut];
    assign init_rec.ns = init_ns[dut];
    assign init_rec.epoch = init_epoch[dut];

    assign key.key = key_data[dut];
    assign key.valid = key_valid[dut];
    assign key.closing = key_closing[dut];
    assign key.key256 = key_key256[dut];
    assign key.gen = key_gen[dut];

    assign err_valid[dut] = seq_err_valid;
    assign err_ctx[dut] = err.ctx;
    assign err_code[dut] = err.code;

    localparam bit TweakSlot = (dut == 0) && !Decrypt;

    assign group_take[dut]  = u_seq.accept;
    assign recomb_plan[dut] = u_seq.u_steal.recomb_plan_q;
    assign recomb_take[dut] = u_seq.recomb_take;

    sj_xts_seq #(
        .Lanes    (Lanes),
        .NumCtx   (NumCtx),
        .NumNs    (NumNs),
        .Decrypt  (Decrypt),
        .TweakSlot(TweakSlot)
    ) u_seq (
        .clk                 (clk),
        .rst_n               (rst_n),
        .ing_seq_valid       (in_valid[dut]),
        .seq_ing_ready       (in_ready[dut]),
        .ing_seq_group       (group),
        .ing_seq_lane_valid  (lane_valid[dut][Lanes-1:0]),
        .ing_seq_piece       (piece),
        .twk_seq_tq_valid    (tq_valid[dut]),
        .seq_twk_tq_ready    (tq_ready[dut]),
        .twk_seq_tq          (entry),
        .twk_seq_init_valid  (init_valid[dut]),
        .seq_twk_init_ready  (init_ready[dut]),
        .twk_seq_init_ctx    (init_ctx[dut]),
        .twk_seq_init_rec    (init_rec),
        .seq_km_rd           (km_rd[dut]),
        .seq_km_slot         (km_slot[dut]),
        .km_seq_key          (key),
        .scope_seq_enable    (scope_enable[dut][NumNs-1:0]),
        .scope_seq_epoch     (scope_epoch[dut][NumNs-1:0]),
        .twk_seq_lane_valid  (TweakSlot && tl_valid[dut]),
        .twk_seq_bubble      (TweakSlot && bubble[dut]),
        .seq_lane_valid      (seq_lane_valid),
        .seq_lane_block      (seq_lane_block),
        .seq_lane_key256     (seq_lane_key256),
        .seq_lane_tag        (seq_lane_tag),
        .lane_seq_valid      (lane_seq_valid),
        .lane_seq_block      (lane_seq_block),
        .lane_seq_tag        (lane_seq_tag),
        .seq_cts_valid       (seq_eg_valid),
        .seq_cts_piece       (seq_eg_piece),
        .cts_seq_recomb_valid(recomb_valid[dut]),
        .seq_cts_recomb_ready(recomb_ready[dut]),
        .cts_seq_recomb_block(recomb_block[dut]),
        .cts_seq_recomb_fail (recomb_fail[dut]),
        .cts_seq_credit      (cts_credit[dut]),
        .eg_seq_credit       (credit[dut][CreditW-1:0]),
        .seq_reg_err_valid   (seq_err_valid),
        .seq_reg_err         (err)
    );

    sj_lane_feed #(
        .Lanes    (Lanes),
        .TweakSlot(TweakSlot)
    ) u_lane_feed (
        .seq_lane_valid (seq_lane_valid),
        .seq_lane_block (seq_lane_block),
        .seq_lane_key256(seq_lane_key256),
        .seq_lane_tag   (seq_lane_tag),
        .km_lane_key    (key.key),
        .twk_lane_valid (tl_valid[dut]),
        .twk_lane_block (tl_block[dut]),
        .twk_lane_key   (tl_key[dut]),
        .twk_lane_key256(tl_key256[dut]),
        .lane_in_valid  (lane_in_valid),
        .lane_in_block  (lane_in_block),
        .lane_in_key    (lane_in_key),
        .lane_in_key256 (lane_in_key256),
        .lane_in_tag    (lane_in_tag)
    );

    // Tweak slot's results
    if (TweakSlot) begin : g_tweak_return
      assign tlo_valid[dut] = lane_seq_valid[0] && lane_seq_tag[0].tweak;
      assign tlo_block[dut] = lane_seq_block[0];
    end else begin : g_no_tweak_return
      assign tlo_valid[dut] = 1'b0;
      assign tlo_block[dut] = '0;
    end

    for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
      sj_aes_lane #(
          .TagW   (LaneTagW),
          .Decrypt(Decrypt)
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
  end

endmodule
