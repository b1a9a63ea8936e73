// Context record RAM with a write buffer in front and a held read.
// Write: wr_valid/wr_ready with wr_ctx and wr_data. Read: rd_en and rd_ctx in
// cycle t give rd_data in t+1, which then follows every later write to that
// context until rd_consume or the next read. snoop_* repeats accepted writes.
//
// Writes drain from the buffer to the RAM in order, one per cycle. A read is
// compared with every buffered entry and with the write of its own cycle, and
// the youngest match replaces the RAM word. We keep a held result as an
// override beside the RAM output, which relies on the RAM wrapper holding its
// read data while rd_en is low. FlatHitSelect is for a user whose rd_ctx
// arrives late: the youngest match is then picked by a one-hot AND-OR and
// the override data loads on every read.
module sj_rec_wbuf
  import sj_pkg::*;
#(
    parameter  int Width   = 128,
    parameter  int NumCtx  = 64,
    parameter  int Entries = 2,
    parameter  bit FlatHitSelect = 1'b0,
    localparam int IndexW  = (NumCtx > 1) ? $clog2(NumCtx) : 1,
    localparam int EntryW  = (Entries > 1) ? $clog2(Entries) : 1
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

  logic read_hit;
  logic [Width-1:0] read_hit_data;

  logic held_q;
  logic [IndexW-1:0] held_index_q;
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

  // Youngest match, the write of this cycle last
  if (FlatHitSelect) begin : g_flat_hit
    logic [Entries:0] match;
    logic [Entries:0] pick;

    always_comb begin
      for (int i = 0; i < Entries; i++) begin
        match[i] = entry_valid_q[i] && entry_index_q[i] == rd_index;
      end
      match[Entries] = wr_fire && wr_index == rd_index;

      // Younger matches mask older ones
      for (int i = 0; i <= Entries; i++) begin
        pick[i] = match[i];
        for (int j = i + 1; j <= Entries; j++) begin
          if (match[j]) begin
            pick[i] = 1'b0;
          end
        end
      end

      read_hit = |match;
      read_hit_data = {Width{pick[Entries]}} & wr_data;
      for (int i = 0; i < Entries; i++) begin
        read_hit_data = read_hit_data | ({Width{pick[i]}} & entry_data_q[i]);
      end
    end

    // The data loads on every read, also after a miss, where override_q is
    // cleared and hides it. Its enable then does not wait for the compare.
    always_ff @(posedge clk) begin
      if (rd_en) begin
        override_data_q <= read_hit_data;
      end else if (held_q && wr_fire && wr_index == held_index_q) begin
        override_data_q <= wr_data;
      end
    end

  end else begin : g_priority_hit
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

    always_ff @(posedge clk) begin
      if (rd_en) begin
        if (read_hit) begin
          override_data_q <= read_hit_data;
        end
      end else if (held_q && wr_fire && wr_index == held_index_q) begin
        override_data_q <= wr_data;
      end
    end

  end

  // Held read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
      held_index_q <= '0;
      override_q <= 1'b0;
    end else begin
      if (rd_en) begin
        held_q <= 1'b1;
        held_index_q <= rd_index;
        override_q <= read_hit;
      end else begin
        if (rd_consume) begin
          held_q <= 1'b0;
        end
        if (held_q && wr_fire && wr_index == held_index_q) begin
          override_q <= 1'b1;
        end
      end
    end
  end

  assign rd_data = override_q ? override_data_q : ram_rd_data;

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
