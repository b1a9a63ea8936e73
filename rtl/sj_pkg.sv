// Shared widths, constants and the structs passed between units
package sj_pkg;

  // Identifier widths are sized for the large build in both builds. A value at
  // or above the build's count is rejected where it enters the block.
  localparam int BlockW = 128;
  localparam int KeyW = 256;
  localparam int CtxW = 8;
  localparam int SlotW = 8;
  localparam int NsW = 5;
  localparam int GenW = 16;
  localparam int EpochW = 16;
  localparam int UnitW = 64;
  localparam int BlockIdxW = 20;
  localparam int IoBytesW = 32;
  localparam int ChunkBytesW = 13;
  localparam int UnitBytesW = 25;
  localparam int PieceBytesW = 5;
  localparam int OpenBytesW = 4;
  localparam int ErrCodeW = 5;
  localparam int ApbAddrW = 12;
  localparam int ApbDataW = 32;

  // Pipeline depths
  localparam int LaneLatency = 28;
  localparam int ChunkBufBeats = 64;
  localparam int HeaderQueueDepth = 4;
  localparam int EgressDepth = 80;
  localparam int TweakQueueDepth = 8;
  localparam int FirstTweakDepth = 4;
  localparam int EgressHeaderDepth = 16;
  localparam int ScopeLatency = 4;
  // Cycles from a beat's handshake at an ingress port to its lane issue on the
  // path that just meets the latency target, that of a chunk's first beat,
  // which waits for its segment
  localparam int IngressIssueCycles = 8;
  // Cycles a tweak job of the small build waits ahead of the resolver, so
  // that it reaches the write lane exactly IngressIssueCycles after the
  // bubble it asked the write port for
  localparam int TweakSlotDelay = IngressIssueCycles - ScopeLatency - 2;
  localparam int MaxChunkBytes = 4096;
  localparam int WrappedMaxWords = 18;
  localparam int ZeroizeDrain = LaneLatency + 8;

  typedef enum logic {
    DirEnc = 1'b0,
    DirDec = 1'b1
  } dir_e;

  // Context error codes, also the register encoding
  typedef enum logic [ErrCodeW-1:0] {
    ErrNone        = 5'd0,
    ErrNsDisabled  = 5'd1,
    ErrBlockRange  = 5'd2,
    ErrStealSplit  = 5'd3,
    ErrUnitRange   = 5'd4,
    ErrUnaligned   = 5'd5,
    ErrJumpMissing = 5'd6,
    ErrIdleChunk   = 5'd7,
    ErrWrongDir    = 5'd8,
    ErrOverrun     = 5'd9,
    ErrFraming     = 5'd10,
    ErrScope       = 5'd11,
    ErrEpoch       = 5'd12,
    ErrSlot        = 5'd13,
    ErrUnitWrap    = 5'd15
  } err_code_e;

  // Descriptor refusal causes
  typedef enum logic [1:0] {
    RefuseNone  = 2'd0,
    RefuseBusy  = 2'd1,
    RefuseZero  = 2'd2,
    RefuseCtxId = 2'd3
  } refuse_e;

  // Key load results, also the register encoding
  typedef enum logic [3:0] {
    LoadNone      = 4'd0,
    LoadOk        = 4'd1,
    LoadIntegrity = 4'd2,
    LoadSameKeys  = 4'd3,
    LoadSize      = 4'd4,
    LoadOccupied  = 4'd5,
    LoadNoKek     = 4'd6,
    LoadAborted   = 4'd7,
    LoadSlotRange = 4'd8,
    LoadNotReady  = 4'd9
  } load_result_e;

  // Namespace commit results, also the register encoding
  typedef enum logic [2:0] {
    CommitNone     = 3'd0,
    CommitOk       = 3'd1,
    CommitEnabled  = 3'd2,
    CommitUnitSize = 3'd3,
    CommitSlots    = 3'd4,
    CommitLimit    = 3'd5,
    CommitRange    = 3'd6,
    CommitIndex    = 3'd7
  } commit_result_e;

  // Planner cut stage modes
  typedef enum logic [2:0] {
    ModeIdle    = 3'd0,
    ModeBad     = 3'd1,
    ModeEnded   = 3'd2,
    ModeOverrun = 3'd3,
    ModeFailed  = 3'd4,
    ModeCut     = 3'd5,
    ModeWrap    = 3'd6
  } plan_mode_e;

  // Host descriptor
  typedef struct packed {
    logic [CtxW-1:0]      ctx;
    logic [NsW-1:0]       ns;
    dir_e                 dir;
    logic [UnitW-1:0]     unit;
    logic [BlockIdxW-1:0] block;
    logic [IoBytesW-1:0]  bytes;
  } desc_t;

  // Committed namespace entry
  typedef struct packed {
    logic                  enable;
    logic                  rotate;
    logic                  limit44;
    logic [SlotW-1:0]      base;
    logic [3:0]            modulus_m1;
    logic [5:0]            shift;
    logic [UnitBytesW-1:0] unit_bytes;
    logic [UnitW-1:0]      first_unit;
    logic [UnitW-1:0]      last_unit;
    logic [EpochW-1:0]     epoch;
  } ns_entry_t;

  // Namespace staging registers as committed by software
  typedef struct packed {
    logic                  rotate;
    logic                  limit44;
    logic [SlotW-1:0]      base;
    logic [3:0]            modulus_m1;
    logic [5:0]            shift;
    logic [UnitBytesW-1:0] unit_bytes;
    logic [UnitW-1:0]      first_unit;
    logic [UnitW-1:0]      last_unit;
  } ns_stage_t;

  // Chunk header, ingress to planner
  typedef struct packed {
    logic [CtxW-1:0]        ctx;
    logic [ChunkBytesW-1:0] bytes;
    logic                   bad;
  } chunk_hdr_t;

  // Plan segment, planner to repacker. A segment consumes seg_bytes of the
  // chunk and emits (open_bytes + seg_bytes) / 16 full pieces, plus one short
  // piece with the remainder when flush is set. Without flush the remainder
  // is written to the carry record at chunk_last. With hold the last full
  // piece is the held block of a unit with a tail, with tail the short piece
  // is that unit's tail, and with out_last the segment holds the last piece
  // of the chunk that reaches egress. last_piece marks the segment with the
  // chunk's last piece, which is chunk_last unless a carry-only segment
  // follows a tail.
  typedef struct packed {
    logic [CtxW-1:0]        ctx;
    logic                   chunk_first;
    logic                   chunk_last;
    logic [OpenBytesW-1:0]  open_bytes;
    logic [ChunkBytesW-1:0] seg_bytes;
    logic                   flush;
    logic                   hold;
    logic                   tail;
    logic                   out_last;
    logic                   last_piece;
    logic                   unit_begin;
    logic                   tq_pop;
    logic [UnitW-1:0]       unit;
    logic                   fail;
    logic                   idle;
  } seg_t;

  // One piece: a full block or a short piece of 1 to 15 bytes from byte 0.
  // hold marks the last full block of a unit with a tail, tail that unit's
  // tail, and out_last the chunk's last piece that reaches egress.
  typedef struct packed {
    logic [BlockW-1:0]      data;
    logic [PieceBytesW-1:0] bytes;
    logic                   fail;
    logic                   hold;
    logic                   tail;
    logic                   out_last;
  } piece_t;

  // Flags of one repacker output group, shared by its lanes. unit_begin and
  // tq_pop apply to the lane 0 piece.
  typedef struct packed {
    logic [CtxW-1:0]  ctx;
    logic             chunk_first;
    logic             chunk_last;
    logic             unit_begin;
    logic             tq_pop;
    logic [UnitW-1:0] unit;
    logic             fail;
    logic             idle;
  } group_t;

  // Tag that travels through a cipher lane beside the block. chunk_last marks
  // the chunk's last piece that reaches egress.
  typedef struct packed {
    logic [CtxW-1:0]        ctx;
    logic [PieceBytesW-1:0] bytes;
    logic                   fail;
    logic                   chunk_last;
    logic                   hold;
    logic                   tail;
    logic                   recomb;
    logic                   tweak;
  } lane_tag_t;

  localparam int LaneTagW = $bits(lane_tag_t);

  // Finished piece, sequencer to stealing unit. A hold piece carries the
  // cipher output of a unit's last full block, a tail piece the tail's own
  // bytes as they entered, and a recomb piece the recombined block's output.
  typedef struct packed {
    logic [BlockW-1:0]      data;
    logic [PieceBytesW-1:0] bytes;
    logic [CtxW-1:0]        ctx;
    logic                   fail;
    logic                   chunk_last;
    logic                   hold;
    logic                   tail;
    logic                   recomb;
  } seq_piece_t;

  // Held block in the steal record
  typedef struct packed {
    logic [BlockW-1:0] data;
    logic              fail;
  } steal_rec_t;

  // Finished piece, stealing unit to egress
  typedef struct packed {
    logic [BlockW-1:0]      data;
    logic [PieceBytesW-1:0] bytes;
    logic [CtxW-1:0]        ctx;
    logic                   fail;
    logic                   chunk_last;
  } out_piece_t;

  // Egress chunk header, planner to egress
  typedef struct packed {
    logic [CtxW-1:0]        ctx;
    logic [ChunkBytesW-1:0] bytes;
    logic                   io_end;
  } eg_hdr_t;

  // Tweak request, planner or intake to tweak generator
  typedef struct packed {
    logic                 first;
    dir_e                 dir;
    logic [CtxW-1:0]      ctx;
    logic [NsW-1:0]       ns;
    logic [EpochW-1:0]    epoch;
    logic [UnitW-1:0]     unit;
    logic [BlockIdxW-1:0] block;
    logic                 fail;
  } tweak_req_t;

  // Tweak queue entry
  typedef struct packed {
    logic [BlockW-1:0]   tweak;
    logic [SlotW-1:0]    slot;
    logic [GenW-1:0]     gen;
    logic                key256;
    logic                fail;
    logic [ErrCodeW-1:0] code;
    logic [CtxW-1:0]     ctx;
    logic [UnitW-1:0]    unit;
  } tweak_ent_t;

  // Scope resolver request and response
  typedef struct packed {
    logic [NsW-1:0]    ns;
    logic [EpochW-1:0] epoch;
    logic [UnitW-1:0]  unit;
  } scope_req_t;

  typedef struct packed {
    logic [SlotW-1:0]    slot;
    logic                fail;
    logic [ErrCodeW-1:0] code;
  } scope_rsp_t;

  // Key read response, one cycle after the slot is presented
  typedef struct packed {
    logic [KeyW-1:0] key;
    logic            valid;
    logic            closing;
    logic            key256;
    logic [GenW-1:0] gen;
  } key_rsp_t;

  // Slot state as seen by registers
  typedef struct packed {
    logic            valid;
    logic            closing;
    logic            key256;
    logic [GenW-1:0] gen;
  } slot_state_t;

  // Key load command from registers
  typedef struct packed {
    logic [SlotW-1:0]              slot;
    logic                          key256;
    logic [6:0]                    wrapped_bytes;
    logic [WrappedMaxWords*32-1:0] wrapped;
  } load_cmd_t;

  // Error report into the per-context status
  typedef struct packed {
    logic [CtxW-1:0]     ctx;
    logic [ErrCodeW-1:0] code;
  } err_rpt_t;

  // Context records
  typedef struct packed {
    logic                  failed;
    logic [NsW-1:0]        ns;
    logic [EpochW-1:0]     epoch;
    logic [UnitBytesW-1:0] unit_bytes;
    logic [UnitW-1:0]      unit;
    logic [BlockIdxW-1:0]  block;
    logic [OpenBytesW-1:0] open_bytes;
    logic [IoBytesW-1:0]   io_left;
    logic [UnitBytesW-1:0] unit_left;
    logic                  unit_begun;
    logic                  io_first;
    logic                  steal;
  } plan_rec_t;

  typedef struct packed {
    logic [BlockW-1:0] tweak;
    logic [SlotW-1:0]  slot;
    logic [GenW-1:0]   gen;
    logic              key256;
    logic              failed;
    logic [NsW-1:0]    ns;
    logic [EpochW-1:0] epoch;
  } tweak_rec_t;

  typedef logic [BlockW-1:0] carry_rec_t;

  // GF(2^128) doubling in the XTS byte order, byte 0 in bits 7:0
  function automatic logic [BlockW-1:0] xts_double(input logic [BlockW-1:0] value);
    xts_double = {value[BlockW-2:0], 1'b0} ^ {120'd0, {value[BlockW-1], 4'b0000, {3{value[BlockW-1]}}}};
  endfunction

endpackage
