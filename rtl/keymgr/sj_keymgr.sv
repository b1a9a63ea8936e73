// Key slots: the K, K_T and reverse-material RAMs, each with one reader, the
// slot state flops, the load path and the zeroize path. A load checks the
// command as it is taken, starts sj_keymgr_unwrap from a flop in the next
// cycle and writes the three rows in one cycle as it sets the slot valid. A
// zeroize marks the slot closing at once, waits out the lanes and then writes
// zeros, with priority over a load that wants the write port in the same
// cycle. In the next cycle every read port without a read of its own reads
// the zeroed row, which clears the word the RAM holds at its output.
module sj_keymgr
  import sj_pkg::*;
#(
    parameter int NumSlots = 32
) (
    input logic clk,
    input logic rst_n,

    // Root of trust
    input logic [KeyW-1:0] rot_kek,
    input logic            rot_kek_valid,

    // Commands from the register file
    input  logic                     reg_km_load_start,
    input  load_cmd_t                reg_km_load_cmd,
    output logic                     km_reg_load_busy,
    output logic                     km_reg_load_done,
    output load_result_e             km_reg_load_result,
    input  logic                     reg_km_zero_start,
    input  logic         [SlotW-1:0] reg_km_zero_slot,
    output logic                     km_reg_zero_busy,
    output logic                     km_reg_zero_done,
    output logic                     km_reg_ready,
    input  logic         [SlotW-1:0] reg_km_sel,
    output slot_state_t              km_reg_state,

    // K for the encrypt lanes
    input  logic                 seq_km_enc_rd,
    input  logic     [SlotW-1:0] seq_km_enc_slot,
    output key_rsp_t             km_seq_enc_key,

    // Reverse material for the decrypt lanes
    input  logic                 seq_km_dec_rd,
    input  logic     [SlotW-1:0] seq_km_dec_slot,
    output key_rsp_t             km_seq_dec_key,

    // K_T for the tweak path
    input  logic                 twk_km_rd,
    input  logic     [SlotW-1:0] twk_km_slot,
    output key_rsp_t             km_twk_key
);

  localparam int SlotIdxW = (NumSlots > 1) ? $clog2(NumSlots) : 1;
  localparam int DrainW = $clog2(ZeroizeDrain + 1);
  localparam logic [6:0] Wrapped128 = 7'd40;
  localparam logic [6:0] Wrapped256 = 7'd72;

  typedef enum logic [1:0] {
    LdIdle,
    LdStart,
    LdRun,
    LdFinish
  } ld_state_e;

  typedef enum logic [2:0] {
    ZrIdle,
    ZrDrain,
    ZrWrite,
    ZrClear,
    ZrDone
  } zr_state_e;

  slot_state_t [NumSlots-1:0] slot_state_q;

  function automatic logic slot_in_range(input logic [SlotW-1:0] slot);
    slot_in_range = (32'(slot) < NumSlots);
  endfunction

  // Post-reset clear
  logic init_done_q;
  logic [SlotIdxW-1:0] init_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
      init_row_q  <= '0;
    end else if (!init_done_q) begin
      if (32'(init_row_q) == NumSlots - 1) begin
        init_done_q <= 1'b1;
      end else begin
        init_row_q <= init_row_q + SlotIdxW'(1);
      end
    end
  end

  assign km_reg_ready = init_done_q;

  // Zeroize path
  zr_state_e zr_state_q;
  logic [SlotW-1:0] zr_slot_q;
  logic [DrainW-1:0] zr_count_q;
  logic zero_take;
  logic zero_write;
  logic zero_clear;

  assign zero_take  = reg_km_zero_start && init_done_q && (zr_state_q == ZrIdle);
  assign zero_write = (zr_state_q == ZrWrite) && slot_in_range(zr_slot_q);
  assign zero_clear = (zr_state_q == ZrClear) && slot_in_range(zr_slot_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zr_state_q <= ZrIdle;
      zr_slot_q  <= '0;
      zr_count_q <= '0;
    end else begin
      case (zr_state_q)
        ZrIdle: begin
          if (zero_take) begin
            zr_state_q <= ZrDrain;
            zr_slot_q  <= reg_km_zero_slot;
            zr_count_q <= DrainW'(ZeroizeDrain - 2);
          end
        end
        ZrDrain: begin
          if (zr_count_q == '0) begin
            zr_state_q <= ZrWrite;
          end else begin
            zr_count_q <= zr_count_q - DrainW'(1);
          end
        end
        ZrWrite: zr_state_q <= ZrClear;
        ZrClear: zr_state_q <= ZrDone;
        default: zr_state_q <= ZrIdle;
      endcase
    end
  end

  assign km_reg_zero_busy = (zr_state_q != ZrIdle);
  assign km_reg_zero_done = (zr_state_q == ZrDone);

  // Load command checks
  ld_state_e ld_state_q;
  logic [SlotW-1:0] ld_slot_q;
  logic ld_key256_q;
  load_result_e ld_result_q;
  load_result_e start_refusal;
  logic start_in_range;
  logic start_valid;
  logic start_closing;
  logic start_size_ok;
  logic load_take;

  assign load_take = reg_km_load_start && (ld_state_q == LdIdle);
  assign start_in_range = slot_in_range(reg_km_load_cmd.slot);
  assign start_valid = start_in_range && slot_state_q[reg_km_load_cmd.slot[SlotIdxW-1:0]].valid;
  assign start_closing = (start_in_range && slot_state_q[reg_km_load_cmd.slot[SlotIdxW-1:0]].closing) ||
      (zero_take && reg_km_zero_slot == reg_km_load_cmd.slot);
  assign start_size_ok = reg_km_load_cmd.wrapped_bytes ==
      (reg_km_load_cmd.key256 ? Wrapped256 : Wrapped128);

  always_comb begin
    if (!init_done_q) begin
      start_refusal = LoadNotReady;
    end else if (!rot_kek_valid) begin
      start_refusal = LoadNoKek;
    end else if (!start_in_range) begin
      start_refusal = LoadSlotRange;
    end else if (start_valid || start_closing) begin
      start_refusal = LoadOccupied;
    end else if (!start_size_ok) begin
      start_refusal = LoadSize;
    end else begin
      start_refusal = LoadNone;
    end
  end

  // Unwrap engine
  logic engine_start;
  logic engine_clear;
  logic engine_ready;
  load_result_e engine_result;
  logic [KeyW-1:0] engine_k;
  logic [KeyW-1:0] engine_t;
  logic [KeyW-1:0] engine_rev;
  logic load_abort;
  logic load_commit;
  logic load_write;
  logic load_end;
  logic abort_clear_q;

  // The start enables every data register of the engine, so it comes from
  // the load state alone, a cycle after the checks. The engine reads the
  // wrapped words in that cycle, which is safe because the register file
  // applies no other write before the cycle after it.
  assign engine_start = (ld_state_q == LdStart);

  // The row write and the engine clear come from flops alone, because the
  // zeroize command arrives late in the cycle. An abort clears the engine a
  // cycle later, also when it meets the start cycle and the engine has just
  // taken the key. A zeroize of the slot that arrives in the write cycle
  // still aborts the load, so the slot stays invalid and closing, and the
  // zeroize overwrites the row.
  assign load_abort = ((ld_state_q == LdStart) || (ld_state_q == LdRun)) && zero_take &&
      (reg_km_zero_slot == ld_slot_q);
  assign load_write = (ld_state_q == LdRun) && engine_ready &&
      (engine_result == LoadOk) && !zero_write;
  assign load_commit = load_write && !load_abort;
  assign load_end = load_write || ((ld_state_q == LdRun) && engine_ready && engine_result != LoadOk);
  assign engine_clear = load_end || abort_clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_clear_q <= 1'b0;
    end else begin
      abort_clear_q <= load_abort;
    end
  end

  sj_keymgr_unwrap u_unwrap (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (engine_start),
      .start_kek    (rot_kek),
      .start_wrapped(reg_km_load_cmd.wrapped),
      .start_key256 (ld_key256_q),
      .clear        (engine_clear),
      .ready        (engine_ready),
      .result       (engine_result),
      .key_k        (engine_k),
      .key_t        (engine_t),
      .key_rev      (engine_rev)
  );

  // Load sequencing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_state_q  <= LdIdle;
      ld_slot_q   <= '0;
      ld_key256_q <= 1'b0;
      ld_result_q <= LoadNone;
    end else begin
      case (ld_state_q)
        LdIdle: begin
          if (load_take) begin
            ld_slot_q   <= reg_km_load_cmd.slot;
            ld_key256_q <= reg_km_load_cmd.key256;
            ld_result_q <= start_refusal;
            ld_state_q  <= (start_refusal == LoadNone) ? LdStart : LdFinish;
          end
        end
        LdStart: begin
          if (load_abort) begin
            ld_result_q <= LoadAborted;
            ld_state_q  <= LdFinish;
          end else begin
            ld_state_q <= LdRun;
          end
        end
        LdRun: begin
          if (load_abort) begin
            ld_result_q <= LoadAborted;
            ld_state_q  <= LdFinish;
          end else if (load_end) begin
            ld_result_q <= engine_result;
            ld_state_q  <= LdFinish;
          end
        end
        default: ld_state_q <= LdIdle;
      endcase
    end
  end

  assign km_reg_load_busy   = (ld_state_q != LdIdle);
  assign km_reg_load_done   = (ld_state_q == LdFinish);
  assign km_reg_load_result = ld_result_q;

  // Slot rows
  // One write port serves the three RAMs. The zeroize write never collides
  // with the post-reset clear, and a load write that meets it waits a cycle.
  logic row_write;
  logic [SlotIdxW-1:0] row_addr;
  logic [KeyW-1:0] row_k;
  logic [KeyW-1:0] row_t;
  logic [KeyW-1:0] row_rev;

  assign row_write = !init_done_q || zero_write || load_write;

  always_comb begin
    if (!init_done_q) begin
      row_addr = init_row_q;
    end else if (zero_write) begin
      row_addr = zr_slot_q[SlotIdxW-1:0];
    end else begin
      row_addr = ld_slot_q[SlotIdxW-1:0];
    end
  end

  assign row_k   = load_write ? engine_k : '0;
  assign row_t   = load_write ? engine_t : '0;
  assign row_rev = load_write ? engine_rev : '0;

  // Slot state
  logic [SlotIdxW-1:0] update_slot;
  logic [GenW-1:0] update_gen;

  assign update_slot = zero_write ? zr_slot_q[SlotIdxW-1:0] : ld_slot_q[SlotIdxW-1:0];
  assign update_gen  = slot_state_q[update_slot].gen + GenW'(1);

  slot_state_t slot_state_d[NumSlots];

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot
    logic slot_commit;
    logic slot_zero_write;
    logic slot_zero_take;
    logic slot_update;

    assign slot_commit = load_commit && (32'(ld_slot_q) == s);
    assign slot_zero_write = zero_write && (32'(zr_slot_q) == s);
    assign slot_zero_take = zero_take && (32'(reg_km_zero_slot) == s);
    assign slot_update = slot_commit || slot_zero_write || slot_zero_take;

    always_comb begin
      slot_state_d[s] = slot_state_q[s];
      if (slot_zero_write) begin
        slot_state_d[s] = '{valid: 1'b0, closing: 1'b0, key256: 1'b0, gen: update_gen};
      end else begin
        if (slot_commit) begin
          slot_state_d[s].valid  = 1'b1;
          slot_state_d[s].key256 = ld_key256_q;
          slot_state_d[s].gen    = update_gen;
        end
        if (slot_zero_take) begin
          slot_state_d[s].closing = 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_state_q[s] <= '0;
      end else if (slot_update) begin
        slot_state_q[s] <= slot_state_d[s];
      end
    end
  end

  // Register file view
  // The flop takes the selected slot's next state, so a load, zeroize or
  // closing shows in the cycle after it as it does in slot_state_q. Only a
  // new select is a cycle late, which the APB access timing hides.
  slot_state_t km_reg_state_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      km_reg_state_q <= '0;
    end else if (slot_in_range(reg_km_sel)) begin
      km_reg_state_q <= slot_state_d[reg_km_sel[SlotIdxW-1:0]];
    end else begin
      km_reg_state_q <= '0;
    end
  end

  assign km_reg_state = km_reg_state_q;

  // Read ports
  sj_keymgr_port #(
      .NumSlots(NumSlots)
  ) u_port_enc (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_en     (row_write),
      .wr_addr   (row_addr),
      .wr_data   (row_k),
      .slot_state(slot_state_q),
      .zero_take (zero_take),
      .zero_slot (reg_km_zero_slot),
      .rd        (seq_km_enc_rd),
      .rd_slot   (seq_km_enc_slot),
      .clear_rd  (zero_clear),
      .clear_slot(zr_slot_q[SlotIdxW-1:0]),
      .rsp       (km_seq_enc_key)
  );

  sj_keymgr_port #(
      .NumSlots(NumSlots)
  ) u_port_twk (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_en     (row_write),
      .wr_addr   (row_addr),
      .wr_data   (row_t),
      .slot_state(slot_state_q),
      .zero_take (zero_take),
      .zero_slot (reg_km_zero_slot),
      .rd        (twk_km_rd),
      .rd_slot   (twk_km_slot),
      .clear_rd  (zero_clear),
      .clear_slot(zr_slot_q[SlotIdxW-1:0]),
      .rsp       (km_twk_key)
  );

  sj_keymgr_port #(
      .NumSlots(NumSlots)
  ) u_port_dec (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_en     (row_write),
      .wr_addr   (row_addr),
      .wr_data   (row_rev),
      .slot_state(slot_state_q),
      .zero_take (zero_take),
      .zero_slot (reg_km_zero_slot),
      .rd        (seq_km_dec_rd),
      .rd_slot   (seq_km_dec_slot),
      .clear_rd  (zero_clear),
      .clear_slot(zr_slot_q[SlotIdxW-1:0]),
      .rsp       (km_seq_dec_key)
  );

endmodule
