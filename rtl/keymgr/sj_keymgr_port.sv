// One slot RAM and its reader, with the slot state registered beside the
// read. Key bits leave only in the cycle that answers a read of a valid slot
// that is not closing. The RAM keeps its last read word at its output, so
// after a zeroize write an idle port reads the zeroed row once (clear_rd).
module sj_keymgr_port
  import sj_pkg::*;
#(
    parameter  int NumSlots = 32,
    localparam int SlotIdxW = (NumSlots > 1) ? $clog2(NumSlots) : 1
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       wr_en,
    input  logic        [SlotIdxW-1:0] wr_addr,
    input  logic        [    KeyW-1:0] wr_data,
    input  slot_state_t [NumSlots-1:0] slot_state,
    input  logic                       zero_take,
    input  logic        [   SlotW-1:0] zero_slot,
    input  logic                       rd,
    input  logic        [   SlotW-1:0] rd_slot,
    input  logic                       clear_rd,
    input  logic        [SlotIdxW-1:0] clear_slot,
    output key_rsp_t                   rsp
);

  logic in_range;
  slot_state_t selected;
  slot_state_t read_state_q;
  logic read_open;
  logic read_low_q;
  logic read_high_q;
  logic ram_rd_en;
  logic [SlotIdxW-1:0] ram_rd_addr;
  logic [KeyW-1:0] ram_data;

  if (NumSlots >= (1 << SlotW)) begin : g_full
    assign in_range = 1'b1;
  end else begin : g_part
    assign in_range = (rd_slot < SlotW'(NumSlots));
  end

  // A zeroize taken in this cycle already reads as closing
  always_comb begin
    selected = '0;
    if (in_range) begin
      selected = slot_state[rd_slot[SlotIdxW-1:0]];
      selected.closing = selected.closing || (zero_take && zero_slot == rd_slot);
    end
  end

  assign read_open = rd && selected.valid && !selected.closing;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_state_q <= '0;
    end else if (rd) begin
      read_state_q <= selected;
    end
  end

  // Key gates
  // Each half of the key has its own gate flop, which halves the fanout on
  // the flop-to-output path. The upper half also needs an XTS-AES-256 slot,
  // which changes nothing because a 128-bit slot's upper half is zero.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_low_q  <= 1'b0;
      read_high_q <= 1'b0;
    end else begin
      read_low_q  <= read_open;
      read_high_q <= read_open && selected.key256;
    end
  end

  // Clearing read when the port has no read of its own
  assign ram_rd_en   = (rd && in_range) || clear_rd;
  assign ram_rd_addr = (rd && in_range) ? rd_slot[SlotIdxW-1:0] : clear_slot;

  sj_ram_1r1w #(
      .Depth(NumSlots),
      .Width(KeyW)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_data)
  );

  assign rsp.key[KeyW-1:KeyW/2] = read_high_q ? ram_data[KeyW-1:KeyW/2] : '0;
  assign rsp.key[KeyW/2-1:0] = read_low_q ? ram_data[KeyW/2-1:0] : '0;
  assign rsp.valid = read_state_q.valid;
  assign rsp.closing = read_state_q.closing;
  assign rsp.key256 = read_state_q.key256;
  assign rsp.gen = read_state_q.gen;

endmodule
