// Context record RAM with a write buffer in front and a held read.
// Write: wr_valid/wr_ready with wr_ctx and wr_data. Read: rd_en and rd_ctx in
// cycle t give rd_data in t+1, which then follows every later write to that
// context until rd_consume or the next read. snoop_* repeats accepted writes.
//
// Writes drain from the buffer to the RAM in order, one per cycle. A read is
// compared with every buffered entry and with the write of its own cycle, and
// the youngest match replaces the RAM word. We keep a held result as an
// override beside the RAM output, which relies on the RAM wrapper holding its
// read data while rd_en is low. With LateHitSelect, for a user whose rd_ctx
// arrives late, only the compare result is registered with the read, and the
// matching entry is picked from its new place in the buffer in the next cycle.
module sj_rec_wbuf
  import sj_pkg::*;
#(
    parameter  int Width         = 128,
    parameter  int NumCtx        = 64,
    parameter  int Entries       = 2,
    parameter  bit LateHitSelect = 1'b0,
    localparam int IndexW        = (NumCtx > 1) ? $clog2(NumCtx) : 1,
    localparam int EntryW        = (Entries > 1) ? $clog2(Entries) : 1
) (
    input logic clk,
    input logic rst_n,

    input  logic             wr_valid,
    output logic             wr_ready,
    input  logic [ CtxW-1:0] wr_ctx,
    input  logic [Width-1:0] wr_data,

    input  logic             rd_en,
    // Contexts at or above NumCtx are rejected where they enter the block
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ CtxW-1:0] rd_ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [Width-1:0] rd_data,
    input  logic             rd_consume,

    output logic             snoop_valid,
    output logic [ CtxW-1:0] snoop_ctx,
    output logic [Width-1:0] snoop_data
);

  logic [Entries-1:0] entry_valid_q;
  logic [IndexW-1:0] entry_index_q[Entries];
  logic [Width-1:0] entry_data_q[Entries];

  logic shift_valid[Entries];
  logic [IndexW-1:0] shift_index[Entries];
  logic [Width-1:0] shift_data[Entries];
  logic [EntryW-1:0] push_slot;

  logic wr_fire;
  logic drain;
  logic [IndexW-1:0] wr_index;
  logic [IndexW-1:0] rd_index;

  logic held_q;
  logic [IndexW-1:0] held_index_q;
  logic held_wr_hit;
  logic override_q;
  logic [Width-1:0] override_data_q;
  logic [Width-1:0] ram_rd_data;

  assign wr_index = wr_ctx[IndexW-1:0];
  assign rd_index = rd_ctx[IndexW-1:0];
  assign wr_ready = !entry_valid_q[Entries-1];
  assign wr_fire = wr_valid && wr_ready;
  assign drain = entry_valid_q[0];

  assign snoop_valid = wr_fire;
  assign snoop_ctx = wr_ctx;
  assign snoop_data = wr_data;

  // Buffer, oldest in entry 0
  always_comb begin
    for (int i = 0; i < Entries - 1; i++) begin
      shift_valid[i] = drain ? entry_valid_q[i+1] : entry_valid_q[i];
      shift_index[i] = drain ? entry_index_q[i+1] : entry_index_q[i];
      shift_data[i]  = drain ? entry_data_q[i+1] : entry_data_q[i];
    end
    shift_valid[Entries-1] = !drain && entry_valid_q[Entries-1];
    shift_index[Entries-1] = entry_index_q[Entries-1];
    shift_data[Entries-1] = entry_data_q[Entries-1];

    push_slot = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (!shift_valid[i]) begin
        push_slot = EntryW'(i);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
    end else if (drain || wr_fire) begin
      for (int i = 0; i < Entries; i++) begin
        entry_valid_q[i] <= shift_valid[i] || (wr_fire && push_slot == EntryW'(i));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (drain || wr_fire) begin
      for (int i = 0; i < Entries; i++) begin
        if (wr_fire && push_slot == EntryW'(i)) begin
          entry_index_q[i] <= wr_index;
          entry_data_q[i]  <= wr_data;
        end else begin
          entry_index_q[i] <= shift_index[i];
          entry_data_q[i]  <= shift_data[i];
        end
      end
    end
  end

  // Held read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
      held_index_q <= '0;
    end else if (rd_en) begin
      held_q <= 1'b1;
      held_index_q <= rd_index;
    end else if (rd_consume) begin
      held_q <= 1'b0;
    end
  end

  assign held_wr_hit = held_q && wr_fire && wr_index == held_index_q;

  if (!LateHitSelect) begin : g_priority_hit
    logic read_hit;
    logic [Width-1:0] read_hit_data;

    // Youngest match, the write of this cycle last
    always_comb begin
      read_hit = 1'b0;
      read_hit_data = entry_data_q[0];
      for (int i = 0; i < Entries; i++) begin
        if (entry_valid_q[i] && entry_index_q[i] == rd_index) begin
          read_hit = 1'b1;
          read_hit_data = entry_data_q[i];
        end
      end
      if (wr_fire && wr_index == rd_index) begin
        read_hit = 1'b1;
        read_hit_data = wr_data;
      end
    end

    // Override of the RAM word
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        override_q <= 1'b0;
      end else if (rd_en) begin
        override_q <= read_hit;
      end else if (held_wr_hit) begin
        override_q <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        if (read_hit) begin
          override_data_q <= read_hit_data;
        end
      end else if (held_wr_hit) begin
        override_data_q <= wr_data;
      end
    end

    assign rd_data = override_q ? override_data_q : ram_rd_data;

  end else begin : g_late_hit
    logic [Entries:0] match;
    logic [Entries:0] pick;
    logic [Entries-1:0] slot_pick;
    logic [Entries-1:0] slot_pick_q;
    logic slot_hit_q;
    logic [Width-1:0] slot_data;

    // Youngest match, the write of this cycle last
    always_comb begin
      for (int i = 0; i < Entries; i++) begin
        match[i] = entry_valid_q[i] && entry_index_q[i] == rd_index;
      end
      match[Entries] = wr_fire && wr_index == rd_index;

      for (int i = 0; i <= Entries; i++) begin
        pick[i] = match[i];
        for (int j = i + 1; j <= Entries; j++) begin
          if (match[j]) begin
            pick[i] = 1'b0;
          end
        end
      end
    end

    // Entry 0 drains in the read cycle, so its word is taken into the
    // override register on every read. Any other match is found one slot
    // lower in the next cycle, and this cycle's write lands in push_slot.
    always_comb begin
      for (int i = 0; i < Entries; i++) begin
        slot_pick[i] = (i + 1 < Entries && pick[i+1]) ||
                       (pick[Entries] && push_slot == EntryW'(i));
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_pick_q <= '0;
        slot_hit_q  <= 1'b0;
        override_q  <= 1'b0;
      end else begin
        slot_pick_q <= rd_en ? slot_pick : '0;
        slot_hit_q  <= rd_en && |slot_pick;
        if (rd_en) begin
          override_q <= pick[0];
        end else if (held_wr_hit || slot_hit_q) begin
          override_q <= 1'b1;
        end
      end
    end

    // Picked entry, one-hot
    always_comb begin
      slot_data = '0;
      for (int i = 0; i < Entries; i++) begin
        slot_data = slot_data | ({Width{slot_pick_q[i]}} & entry_data_q[i]);
      end
    end

    // The picked entry moves on after this cycle, so it is copied into the
    // override register unless a write to the held context replaces it.
    always_ff @(posedge clk) begin
      if (rd_en) begin
        override_data_q <= entry_data_q[0];
      end else if (held_wr_hit) begin
        override_data_q <= wr_data;
      end else if (slot_hit_q) begin
        override_data_q <= slot_data;
      end
    end

    assign rd_data = slot_hit_q ? slot_data : override_q ? override_data_q : ram_rd_data;
  end

  sj_ram_1r1w #(
      .Depth(NumCtx),
      .Width(Width)
  ) u_ram (
      .clk    (clk),
      .wr_en  (drain),
      .wr_addr(entry_index_q[0]),
      .wr_data(entry_data_q[0]),
      .rd_en  (rd_en),
      .rd_addr(rd_index),
      .rd_data(ram_rd_data)
  );

endmodule
