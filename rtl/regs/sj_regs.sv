// APB4 register file. The setup phase registers the access, the first cycle
// of the access phase decodes it into the response flops, and the second
// drives PREADY and applies a write. Commands leave as one-cycle pulses from
// flops, so the unit that runs them sees the command a cycle after the write,
// and a command the unit cannot take is answered with PSLVERR and dropped.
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

    input  logic rot_kek_valid,
    output logic irq,

    // Namespace table
    output logic                     reg_scope_commit,
    output logic                     reg_scope_disable,
    output logic           [NsW-1:0] reg_scope_ns,
    output ns_stage_t                reg_scope_stage,
    input  logic                     scope_reg_busy,
    input  logic                     scope_reg_done,
    input  commit_result_e           scope_reg_result,
    input  ns_entry_t                scope_reg_entry,

    // Key slots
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

    // Contexts
    output logic    [CtxW-1:0] reg_ctx_sel,
    input  logic               ctx_reg_busy,
    input  logic               ctx_reg_dir,
    input  logic               ctx_reg_pending,
    input  logic               ctx_reg_refuse_valid,
    input  refuse_e            ctx_reg_refuse_cause,
    input  logic    [CtxW-1:0] ctx_reg_refuse_ctx,

    // Error reports from every unit
    input logic     [NumErrSrc-1:0] err_valid,
    input err_rpt_t [NumErrSrc-1:0] err_rpt
);

  // Register offsets, in words
  localparam int WordW = ApbAddrW - 2;
  localparam logic [WordW-1:0] AddrId = WordW'('h000 >> 2);
  localparam logic [WordW-1:0] AddrBuild = WordW'('h004 >> 2);
  localparam logic [WordW-1:0] AddrStatus = WordW'('h008 >> 2);
  localparam logic [WordW-1:0] AddrIrqStatus = WordW'('h010 >> 2);
  localparam logic [WordW-1:0] AddrIrqEnable = WordW'('h014 >> 2);
  localparam logic [WordW-1:0] AddrNsSel = WordW'('h020 >> 2);
  localparam logic [WordW-1:0] AddrNsCfg = WordW'('h024 >> 2);
  localparam logic [WordW-1:0] AddrNsUnit = WordW'('h028 >> 2);
  localparam logic [WordW-1:0] AddrNsFirstLo = WordW'('h02C >> 2);
  localparam logic [WordW-1:0] AddrNsFirstHi = WordW'('h030 >> 2);
  localparam logic [WordW-1:0] AddrNsLastLo = WordW'('h034 >> 2);
  localparam logic [WordW-1:0] AddrNsLastHi = WordW'('h038 >> 2);
  localparam logic [WordW-1:0] AddrNsCmd = WordW'('h03C >> 2);
  localparam logic [WordW-1:0] AddrNsState = WordW'('h040 >> 2);
  localparam logic [WordW-1:0] AddrKeyWrap0 = WordW'('h080 >> 2);
  localparam logic [WordW-1:0] AddrKeyLen = WordW'('h0C8 >> 2);
  localparam logic [WordW-1:0] AddrSlotCmd = WordW'('h0CC >> 2);
  localparam logic [WordW-1:0] AddrLoadStatus = WordW'('h0D0 >> 2);
  localparam logic [WordW-1:0] AddrZeroStatus = WordW'('h0D4 >> 2);
  localparam logic [WordW-1:0] AddrSlotSel = WordW'('h0D8 >> 2);
  localparam logic [WordW-1:0] AddrSlotState = WordW'('h0DC >> 2);
  localparam logic [WordW-1:0] AddrCtxSel = WordW'('h100 >> 2);
  localparam logic [WordW-1:0] AddrCtxState = WordW'('h104 >> 2);
  localparam logic [WordW-1:0] AddrDescErr = WordW'('h110 >> 2);
  localparam logic [WordW-1:0] AddrGlobalErr = WordW'('h114 >> 2);
  localparam logic [WordW-1:0] AddrErrPend0 = WordW'('h180 >> 2);

  localparam logic [ApbDataW-1:0] IdValue = 32'h534A_4943;
  localparam int PendWords = 8;
  localparam int CtxIdxW = $clog2(NumCtx);
  localparam int IrqW = 5;
  localparam int IrqCtxErr = 0;
  localparam int IrqRefuse = 1;
  localparam int IrqLoad = 2;
  localparam int IrqZero = 3;
  localparam int IrqNs = 4;

  typedef enum logic [1:0] {
    SlotOpNone = 2'd0,
    SlotOpLoad = 2'd1,
    SlotOpZero = 2'd2
  } slot_op_e;

  // Access captured in the setup phase
  logic [     WordW-1:0] apb_word_q;
  logic                  apb_write_q;
  logic [  ApbDataW-1:0] apb_wdata_q;
  logic [ApbDataW/8-1:0] apb_strb_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_word_q  <= '0;
      apb_write_q <= 1'b0;
      apb_wdata_q <= '0;
      apb_strb_q  <= '0;
    end else if (psel && !penable) begin
      apb_word_q  <= paddr[ApbAddrW-1:2];
      apb_write_q <= pwrite;
      apb_wdata_q <= pwdata;
      apb_strb_q  <= pstrb;
    end
  end

  // Access phase, first cycle decodes and second cycle responds
  logic apb_decode;
  logic pready_q;
  logic pslverr_q;

  assign apb_decode = psel && penable && !pready_q;

  // Access decode
  logic                apb_full_strobe;
  logic [ApbDataW-1:0] apb_mask;
  logic                wrap_hit;
  logic [         4:0] wrap_index;
  logic                pend_hit;
  logic [         2:0] pend_index;

  assign apb_full_strobe = (apb_strb_q == '1);
  assign wrap_hit        = (apb_word_q >= AddrKeyWrap0)
                        && (apb_word_q < AddrKeyWrap0 + WordW'(WrappedMaxWords));
  assign wrap_index = 5'(apb_word_q - AddrKeyWrap0);
  assign pend_hit = (apb_word_q >= AddrErrPend0)
                 && (apb_word_q < AddrErrPend0 + WordW'(PendWords));
  assign pend_index = 3'(apb_word_q - AddrErrPend0);

  for (genvar lane = 0; lane < ApbDataW / 8; lane++) begin : g_mask
    assign apb_mask[8*lane+:8] = {8{apb_strb_q[lane]}};
  end

  function automatic logic [ApbDataW-1:0] merge(input logic [ApbDataW-1:0] old_value,
                                                input logic [ApbDataW-1:0] new_value,
                                                input logic [ApbDataW-1:0] mask);
    merge = (old_value & ~mask) | (new_value & mask);
  endfunction

  // Storage registers
  logic     [    IrqW-1:0] irq_event_q;
  logic     [    IrqW-1:0] irq_enable_q;
  logic     [     NsW-1:0] ns_sel_q;
  logic     [ApbDataW-1:0] ns_cfg_q;
  logic     [ApbDataW-1:0] ns_unit_q;
  logic     [   UnitW-1:0] ns_first_q;
  logic     [   UnitW-1:0] ns_last_q;
  logic     [ApbDataW-1:0] key_wrap_q       [WrappedMaxWords];
  logic     [         6:0] key_len_q;
  logic     [   SlotW-1:0] load_slot_q;
  logic                    load_key256_q;
  logic     [   SlotW-1:0] zero_slot_q;
  logic                    zero_done_q;
  logic     [   SlotW-1:0] slot_sel_q;
  logic     [    CtxW-1:0] ctx_sel_q;
  logic                    desc_err_valid_q;
  refuse_e                 desc_err_cause_q;
  logic     [    CtxW-1:0] desc_err_ctx_q;
  logic                    global_err_q;
  logic     [ErrCodeW-1:0] ctx_err_code_q   [         NumCtx];

  // Command checks
  slot_op_e                slot_op;
  logic                    slot_cmd_ok;
  logic                    ns_cmd_ok;
  logic                    write_error;
  logic                    read_error;

  assign slot_op = slot_op_e'(apb_wdata_q[13:12]);

  // A command pulse is over before the next access reaches its decode cycle,
  // so the busy inputs alone tell whether the unit can take a command.
  always_comb begin
    slot_cmd_ok = 1'b0;
    if (apb_full_strobe && km_reg_ready) begin
      unique case (slot_op)
        SlotOpLoad: slot_cmd_ok = !km_reg_load_busy;
        SlotOpZero: slot_cmd_ok = !km_reg_zero_busy;
        default:    slot_cmd_ok = 1'b0;
      endcase
    end
  end

  assign ns_cmd_ok = apb_full_strobe && !scope_reg_busy && (apb_wdata_q[1:0] != 2'b11)
                  && (apb_wdata_q[1:0] != 2'b00);

  // Write errors
  always_comb begin
    write_error = 1'b0;
    unique case (1'b1)
      wrap_hit, pend_hit: write_error = 1'b0;
      default: begin
        unique case (apb_word_q)
          AddrIrqStatus, AddrIrqEnable, AddrNsSel, AddrNsCfg, AddrNsUnit, AddrNsFirstLo,
          AddrNsFirstHi, AddrNsLastLo, AddrNsLastHi, AddrKeyLen, AddrSlotSel, AddrCtxSel,
          AddrDescErr, AddrGlobalErr:
          write_error = 1'b0;
          AddrNsCmd: write_error = !ns_cmd_ok;
          AddrSlotCmd: write_error = !slot_cmd_ok;
          default: write_error = 1'b1;
        endcase
      end
    endcase
  end

  // Writes apply at the end of the second access cycle, unless refused
  logic write_apply;
  logic slot_cmd_apply;
  logic ns_cmd_apply;

  assign write_apply    = pready_q && apb_write_q && !pslverr_q;
  assign slot_cmd_apply = write_apply && (apb_word_q == AddrSlotCmd);
  assign ns_cmd_apply   = write_apply && (apb_word_q == AddrNsCmd);

  // Command stage
  logic ns_commit_q;
  logic ns_disable_q;
  logic load_start_q;
  logic zero_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ns_commit_q  <= 1'b0;
      ns_disable_q <= 1'b0;
      load_start_q <= 1'b0;
      zero_start_q <= 1'b0;
    end else begin
      ns_commit_q  <= ns_cmd_apply && apb_wdata_q[0];
      ns_disable_q <= ns_cmd_apply && apb_wdata_q[1];
      load_start_q <= slot_cmd_apply && (slot_op == SlotOpLoad);
      zero_start_q <= slot_cmd_apply && (slot_op == SlotOpZero);
    end
  end

  // Commands
  assign reg_scope_commit              = ns_commit_q;
  assign reg_scope_disable             = ns_disable_q;
  assign reg_scope_ns                  = ns_sel_q;
  assign reg_km_load_start             = load_start_q;
  assign reg_km_zero_start             = zero_start_q;
  assign reg_km_zero_slot              = zero_slot_q;

  assign reg_scope_stage.rotate        = ns_cfg_q[0];
  assign reg_scope_stage.limit44       = ns_cfg_q[1];
  assign reg_scope_stage.base          = ns_cfg_q[15:8];
  assign reg_scope_stage.modulus_m1    = ns_cfg_q[19:16];
  assign reg_scope_stage.shift         = ns_cfg_q[29:24];
  assign reg_scope_stage.unit_bytes    = ns_unit_q[UnitBytesW-1:0];
  assign reg_scope_stage.first_unit    = ns_first_q;
  assign reg_scope_stage.last_unit     = ns_last_q;

  assign reg_km_load_cmd.slot          = load_slot_q;
  assign reg_km_load_cmd.key256        = load_key256_q;
  assign reg_km_load_cmd.wrapped_bytes = key_len_q;
  for (genvar word = 0; word < WrappedMaxWords; word++) begin : g_wrapped
    assign reg_km_load_cmd.wrapped[32*word+:32] = key_wrap_q[word];
  end

  assign reg_km_sel = slot_sel_q;
  assign reg_ctx_sel = ctx_sel_q;

  // Context error pending bits
  logic [PendWords*32-1:0] ctx_err_pend;

  always_comb begin
    ctx_err_pend = '0;
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      ctx_err_pend[ctx] = (ctx_err_code_q[ctx] != ErrNone);
    end
  end

  // Interrupt status
  logic [IrqW-1:0] irq_status;

  always_comb begin
    irq_status            = irq_event_q;
    irq_status[IrqCtxErr] = |ctx_err_pend;
  end

  // Read data
  logic [ApbDataW-1:0] read_data;

  always_comb begin
    read_data  = '0;
    read_error = 1'b0;
    if (wrap_hit) begin
      read_data = '0;
    end else if (pend_hit) begin
      read_data = ctx_err_pend[32*pend_index+:32];
    end else begin
      unique case (apb_word_q)
        AddrId:        read_data = IdValue;
        AddrBuild: begin
          read_data[3:0]   = 4'(Lanes);
          read_data[12:4]  = 9'(NumSlots);
          read_data[21:13] = 9'(NumCtx);
          read_data[27:22] = 6'(NumNs);
        end
        AddrStatus:    read_data[1:0] = {km_reg_ready, rot_kek_valid};
        AddrIrqStatus: read_data[IrqW-1:0] = irq_status;
        AddrIrqEnable: read_data[IrqW-1:0] = irq_enable_q;
        AddrNsSel:     read_data[NsW-1:0] = ns_sel_q;
        AddrNsCfg:     read_data = ns_cfg_q;
        AddrNsUnit:    read_data = ns_unit_q;
        AddrNsFirstLo: read_data = ns_first_q[31:0];
        AddrNsFirstHi: read_data = ns_first_q[63:32];
        AddrNsLastLo:  read_data = ns_last_q[31:0];
        AddrNsLastHi:  read_data = ns_last_q[63:32];
        AddrNsCmd: begin
          read_data[0]   = scope_reg_busy;
          read_data[6:4] = scope_reg_result;
        end
        AddrNsState: begin
          read_data[0]     = scope_reg_entry.enable;
          read_data[31:16] = scope_reg_entry.epoch;
        end
        AddrKeyLen:    read_data[6:0] = key_len_q;
        AddrSlotCmd:   read_data = '0;
        AddrLoadStatus: begin
          read_data[0]    = km_reg_load_busy;
          read_data[7:4]  = km_reg_load_result;
          read_data[15:8] = load_slot_q;
        end
        AddrZeroStatus: begin
          read_data[0]    = km_reg_zero_busy;
          read_data[1]    = zero_done_q;
          read_data[15:8] = zero_slot_q;
        end
        AddrSlotSel:   read_data[SlotW-1:0] = slot_sel_q;
        AddrSlotState: begin
          read_data[0]     = km_reg_state.valid;
          read_data[1]     = km_reg_state.closing;
          read_data[2]     = km_reg_state.key256;
          read_data[31:16] = km_reg_state.gen;
        end
        AddrCtxSel:    read_data[CtxW-1:0] = ctx_sel_q;
        AddrCtxState: begin
          read_data[0] = ctx_reg_busy;
          read_data[1] = ctx_reg_dir;
          read_data[2] = ctx_reg_pending;
          read_data[12:8] = (32'(ctx_sel_q) < NumCtx) ? ctx_err_code_q[ctx_sel_q[CtxIdxW-1:0]] : '0;
        end
        AddrDescErr: begin
          read_data[0]    = desc_err_valid_q;
          read_data[2:1]  = desc_err_cause_q;
          read_data[15:8] = desc_err_ctx_q;
        end
        AddrGlobalErr: read_data[0] = global_err_q;
        default:       read_error = 1'b1;
      endcase
    end
  end

  // Response flops, loaded in the decode cycle and cleared after the response
  logic [ApbDataW-1:0] prdata_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q  <= apb_decode;
      pslverr_q <= apb_decode && (apb_write_q ? write_error : read_error);
      prdata_q  <= (apb_decode && !apb_write_q) ? read_data : '0;
    end
  end

  assign pready  = pready_q;
  assign pslverr = pslverr_q;
  assign prdata  = prdata_q;

  // Interrupt, from a flop because the context error OR is deep
  logic irq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status & irq_enable_q);
    end
  end

  assign irq = irq_q;

  // Control and staging registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
      ns_sel_q     <= '0;
      ns_cfg_q     <= '0;
      ns_unit_q    <= '0;
      ns_first_q   <= '0;
      ns_last_q    <= '0;
      key_len_q    <= '0;
      slot_sel_q   <= '0;
      ctx_sel_q    <= '0;
    end else if (write_apply) begin
      unique case (apb_word_q)
        AddrIrqEnable: irq_enable_q <= IrqW'(merge(32'(irq_enable_q), apb_wdata_q, apb_mask));
        AddrNsSel: ns_sel_q <= NsW'(merge(32'(ns_sel_q), apb_wdata_q, apb_mask));
        AddrNsCfg: ns_cfg_q <= merge(ns_cfg_q, apb_wdata_q, apb_mask) & 32'h3F0F_FF03;
        AddrNsUnit: ns_unit_q <= merge(ns_unit_q, apb_wdata_q, apb_mask) & 32'h01FF_FFFF;
        AddrNsFirstLo: ns_first_q[31:0] <= merge(ns_first_q[31:0], apb_wdata_q, apb_mask);
        AddrNsFirstHi: ns_first_q[63:32] <= merge(ns_first_q[63:32], apb_wdata_q, apb_mask);
        AddrNsLastLo: ns_last_q[31:0] <= merge(ns_last_q[31:0], apb_wdata_q, apb_mask);
        AddrNsLastHi: ns_last_q[63:32] <= merge(ns_last_q[63:32], apb_wdata_q, apb_mask);
        AddrKeyLen: key_len_q <= 7'(merge(32'(key_len_q), apb_wdata_q, apb_mask));
        AddrSlotSel: slot_sel_q <= SlotW'(merge(32'(slot_sel_q), apb_wdata_q, apb_mask));
        AddrCtxSel: ctx_sel_q <= CtxW'(merge(32'(ctx_sel_q), apb_wdata_q, apb_mask));
        default: ;
      endcase
    end
  end

  // Wrapped key staging, write-only
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int word = 0; word < WrappedMaxWords; word++) begin
        key_wrap_q[word] <= '0;
      end
    end else if (write_apply && wrap_hit) begin
      key_wrap_q[wrap_index] <= merge(key_wrap_q[wrap_index], apb_wdata_q, apb_mask);
    end
  end

  // Slot command operands, kept for the status registers
  logic load_cmd_apply;
  logic zero_cmd_apply;

  assign load_cmd_apply = slot_cmd_apply && (slot_op == SlotOpLoad);
  assign zero_cmd_apply = slot_cmd_apply && (slot_op == SlotOpZero);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_slot_q   <= '0;
      load_key256_q <= 1'b0;
      zero_slot_q   <= '0;
      zero_done_q   <= 1'b0;
    end else begin
      if (load_cmd_apply) begin
        load_slot_q   <= apb_wdata_q[7:0];
        load_key256_q <= apb_wdata_q[8];
      end
      if (zero_cmd_apply) begin
        zero_slot_q <= apb_wdata_q[7:0];
        zero_done_q <= 1'b0;
      end else if (km_reg_zero_done) begin
        zero_done_q <= 1'b1;
      end
    end
  end

  // Interrupt events, write 1 to clear; a new event in the same cycle wins
  logic [IrqW-1:0] irq_set;
  logic [IrqW-1:0] irq_clear;

  always_comb begin
    irq_set            = '0;
    irq_set[IrqRefuse] = ctx_reg_refuse_valid;
    irq_set[IrqLoad]   = km_reg_load_done;
    irq_set[IrqZero]   = km_reg_zero_done;
    irq_set[IrqNs]     = scope_reg_done;
  end
  assign irq_clear = (write_apply && (apb_word_q == AddrIrqStatus))
                   ? (apb_wdata_q[IrqW-1:0] & apb_mask[IrqW-1:0]) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_event_q <= '0;
    end else if (|irq_set || |irq_clear) begin
      irq_event_q <= (irq_event_q & ~irq_clear) | irq_set;
    end
  end

  // Descriptor refusals keep the first cause until cleared
  logic desc_err_clear;
  assign desc_err_clear = write_apply && (apb_word_q == AddrDescErr) && apb_wdata_q[0]
                       && apb_strb_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_err_valid_q <= 1'b0;
      desc_err_cause_q <= RefuseNone;
      desc_err_ctx_q   <= '0;
    end else if (ctx_reg_refuse_valid && (!desc_err_valid_q || desc_err_clear)) begin
      desc_err_valid_q <= 1'b1;
      desc_err_cause_q <= ctx_reg_refuse_cause;
      desc_err_ctx_q   <= ctx_reg_refuse_ctx;
    end else if (desc_err_clear) begin
      desc_err_valid_q <= 1'b0;
      desc_err_cause_q <= RefuseNone;
      desc_err_ctx_q   <= '0;
    end
  end

  // Error reports for contexts outside the build
  logic global_err_set;
  logic global_err_clear;

  always_comb begin
    global_err_set = 1'b0;
    for (int source = 0; source < NumErrSrc; source++) begin
      if (err_valid[source] && (32'(err_rpt[source].ctx) >= NumCtx)) begin
        global_err_set = 1'b1;
      end
    end
  end

  assign global_err_clear = write_apply && (apb_word_q == AddrGlobalErr) && apb_wdata_q[0]
                         && apb_strb_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      global_err_q <= 1'b0;
    end else if (global_err_set || global_err_clear) begin
      global_err_q <= global_err_set;
    end
  end

  // Per-context error codes: the first report wins, and a report in the
  // cycle that software clears the code is kept.
  logic [PendWords*32-1:0] pend_clear;

  always_comb begin
    pend_clear = '0;
    if (write_apply && pend_hit) begin
      pend_clear[32*pend_index+:32] = apb_wdata_q & apb_mask;
    end
  end

  for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_ctx_err
    logic                report_hit;
    logic [ErrCodeW-1:0] report_code;

    always_comb begin
      report_hit  = 1'b0;
      report_code = ErrNone;
      for (int source = NumErrSrc - 1; source >= 0; source--) begin
        if (err_valid[source] && (err_rpt[source].ctx == CtxW'(ctx))
            && (err_rpt[source].code != ErrNone)) begin
          report_hit  = 1'b1;
          report_code = err_rpt[source].code;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctx_err_code_q[ctx] <= ErrNone;
      end else if (report_hit && ((ctx_err_code_q[ctx] == ErrNone) || pend_clear[ctx])) begin
        ctx_err_code_q[ctx] <= report_code;
      end else if (pend_clear[ctx]) begin
        ctx_err_code_q[ctx] <= ErrNone;
      end
    end
  end

  // Inputs read only in part
  logic unused_inputs;
  assign unused_inputs = ^{pprot, paddr[1:0], scope_reg_entry, pend_clear};

endmodule
