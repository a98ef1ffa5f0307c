// Lamongan-LL shared definitions

package lmg_pkg;

  // Tile shape
  localparam int unsigned NumPorts = 4;
  localparam int unsigned NumLanes = 4;
  localparam int unsigned NumVcs = 4;
  localparam int unsigned LaneBits = 256;
  localparam int unsigned HalfBytes = 128;
  localparam int unsigned HalfBits = HalfBytes * 8;
  localparam int unsigned FlitBytes = 2 * HalfBytes;
  localparam int unsigned FlitBits = FlitBytes * 8;

  // Flit layout, in bytes from byte 0
  localparam int unsigned HeaderBytes = 6;
  localparam int unsigned DescOffset = 6;
  localparam int unsigned DescBytes = 10;
  localparam int unsigned SlotsPerHalf = 7;
  localparam int unsigned NumSlots = 2 * SlotsPerHalf;
  localparam int unsigned SlotCountBits = $clog2(NumSlots + 1);
  localparam int unsigned GranuleBytes = 16;
  localparam int unsigned GranuleBits = GranuleBytes * 8;
  localparam int unsigned Slot0Offset = 16;
  localparam int unsigned Slot7Offset = 128;
  localparam int unsigned CrcOffset = 240;
  localparam int unsigned CrcBytes = 8;
  localparam int unsigned ParityOffset = 248;
  localparam int unsigned ParityBytes = 8;
  localparam int unsigned NumCodewords = 4;
  localparam int unsigned TagSlot = 13;

  // Sequence space and windows
  localparam int unsigned SeqBits = 10;
  localparam int unsigned WindowFlits = 256;
  localparam int unsigned WindowBits = 8;
  localparam int unsigned NakQueueDepth = 8;
  localparam int unsigned MaxReplays = 3;

  // Credits, granules per VC, compared modulo 2^CreditBits
  localparam int unsigned CreditBits = 13;

  // Messages
  localparam int unsigned MaxMsgGranules = 32;
  localparam int unsigned BeatGranules = 8;
  localparam int unsigned BeatBytes = BeatGranules * GranuleBytes;
  localparam int unsigned BeatBits = BeatBytes * 8;
  localparam int unsigned TuserBits = 4;

  // Reduction
  localparam int unsigned MaxContexts = 256;
  localparam int unsigned ContextBits = 8;
  localparam int unsigned ChunkBits = 16;
  localparam int unsigned MaxRanks = 4;
  localparam int unsigned RankBits = 2;
  localparam int unsigned BlockBytes = 128;
  localparam int unsigned BlockBits = BlockBytes * 8;
  localparam int unsigned BlockWords = BlockBytes / 4;
  localparam int unsigned RedMsgGranules = 1 + BlockBytes / GranuleBytes;
  localparam int unsigned StagingSlotsMax = 256;

  // APB
  localparam int unsigned ApbAddrBits = 16;
  localparam int unsigned ApbDataBits = 32;

  // Build configuration
  typedef struct packed {
    bit          EnableReduction;
    bit          EnableSec;
    int unsigned NumContexts;
    int unsigned StagingSlots;
    int unsigned RxBufferGranules;
  } lmg_cfg_t;

  localparam lmg_cfg_t LmgCfgDefault = '{
    EnableReduction: 1'b1,
    EnableSec: 1'b0,
    NumContexts: 256,
    StagingSlots: 256,
    RxBufferGranules: 2048
  };

  localparam lmg_cfg_t LmgCfgLink = '{
    EnableReduction: 1'b0,
    EnableSec: 1'b0,
    NumContexts: 256,
    StagingSlots: 256,
    RxBufferGranules: 2048
  };

  localparam lmg_cfg_t LmgCfgSec = '{
    EnableReduction: 1'b1,
    EnableSec: 1'b1,
    NumContexts: 256,
    StagingSlots: 256,
    RxBufferGranules: 2048
  };

  // Reduction engine at 16 contexts, for gate-level runs of lmg_red_ctx only
  localparam lmg_cfg_t LmgCfgSmall = '{
    EnableReduction: 1'b1,
    EnableSec: 1'b0,
    NumContexts: 16,
    StagingSlots: 256,
    RxBufferGranules: 2048
  };

  // Configuration of this build, chosen by the file list
`ifdef LMG_BUILD_LINK
  localparam lmg_cfg_t LmgCfgBuild = LmgCfgLink;
`elsif LMG_BUILD_SEC
  localparam lmg_cfg_t LmgCfgBuild = LmgCfgSec;
`else
  localparam lmg_cfg_t LmgCfgBuild = LmgCfgDefault;
`endif

  // Virtual channels
  typedef enum logic [1:0] {
    VcRequest   = 2'd0,
    VcResponse  = 2'd1,
    VcReduction = 2'd2,
    VcControl   = 2'd3
  } lmg_vc_e;

  // Header ACK/NAK field
  typedef enum logic [1:0] {
    AckNone = 2'd0,
    AckAck  = 2'd1,
    AckNak  = 2'd2,
    AckRsvd = 2'd3
  } lmg_ack_e;

  // Flit header, bytes 0 to 5, bit 0 is bit 0 of byte 0
  typedef struct packed {
    logic [7:0]            reserved;
    logic [CreditBits-1:0] credit_limit;
    logic [1:0]            credit_vc;
    logic [SeqBits-1:0]    ack_seq;
    lmg_ack_e              ack_type;
    logic                  resync;
    logic                  key_slot;
    logic                  data;
    logic [SeqBits-1:0]    seq;
  } lmg_header_t;

  // Slot descriptor, five bits each, descriptor i at flit bits 48 + 5i
  typedef struct packed {
    logic    eom;
    logic    som;
    lmg_vc_e vc;
    logic    valid;
  } lmg_desc_t;

  // Cut mark, flit bits 118 to 120: the message open on vc after the last slot was cut short
  typedef struct packed {
    lmg_vc_e vc;
    logic    valid;
  } lmg_cut_t;

  localparam int unsigned DescReservedBits = DescBytes * 8 - NumSlots * $bits(lmg_desc_t)
                                             - $bits(lmg_cut_t);

  // Flit, bit 8i is bit 0 of byte i
  typedef struct packed {
    logic [ParityBytes*8-1:0]      parity;
    logic [CrcBytes*8-1:0]         crc;
    logic [6:0][GranuleBits-1:0]   slots_high;
    logic [6:0][GranuleBits-1:0]   slots_low;
    logic [DescReservedBits-1:0]   desc_reserved;
    lmg_cut_t                      cut;
    lmg_desc_t [NumSlots-1:0]      desc;
    lmg_header_t                   header;
  } lmg_flit_t;

  // Flit body kept by the replay RAM: descriptors, cut mark, slots and key slot
  typedef struct packed {
    logic                           key_slot;
    lmg_cut_t                       cut;
    lmg_desc_t [NumSlots-1:0]       desc;
    logic [NumSlots-1:0][GranuleBits-1:0] slots;
  } lmg_body_t;

  localparam int unsigned BodyBits = $bits(lmg_body_t);

  // Half-flit beat on the transmit and receive pipelines
  typedef struct packed {
    logic                valid;
    logic                second;
    logic [HalfBits-1:0] data;
  } lmg_half_t;

  // Whole flit after the receive CRC check
  typedef struct packed {
    logic                valid;
    logic                good;
    logic [FlitBits-1:0] data;
  } lmg_rx_flit_t;

  // New data flit from tx_pack (through lmg_sec) to lmg_replay
  typedef struct packed {
    logic               valid;
    logic [SeqBits-1:0] seq;
    lmg_body_t          body;
  } lmg_tx_flit_t;

  // Header fields of a CRC-good flit, to lmg_replay, tx_pack and lmg_lsm
  typedef struct packed {
    logic               valid;
    lmg_header_t        header;
  } lmg_rx_ctl_t;

  // Receive state advertised back to the peer by rx_order
  typedef struct packed {
    logic [SeqBits-1:0]                  ack_seq;
    logic                                nak_valid;
    logic [SeqBits-1:0]                  nak_seq;
    logic [NumVcs-1:0][CreditBits-1:0]   credit_limit;
  } lmg_rx_adv_t;

  // Granule moved by the unpacker
  typedef struct packed {
    logic                   valid;
    logic                   som;
    logic                   eom;
    lmg_vc_e                vc;
    logic [GranuleBits-1:0] data;
  } lmg_granule_t;

  // AXI4-Stream, TUSER bit fields
  localparam int unsigned TuserVcLsb = 0;
  localparam int unsigned TuserStart = 2;
  localparam int unsigned TuserError = 3;

  typedef struct packed {
    logic                   tvalid;
    logic [BeatBits-1:0]    tdata;
    logic [BeatBytes-1:0]   tkeep;
    logic                   tlast;
    logic [TuserBits-1:0]   tuser;
  } lmg_axis_req_t;

  typedef struct packed {
    logic tready;
  } lmg_axis_rsp_t;

  // APB4
  typedef struct packed {
    logic                   psel;
    logic                   penable;
    logic                   pwrite;
    logic [ApbAddrBits-1:0] paddr;
    logic [ApbDataBits-1:0] pwdata;
    logic [3:0]             pstrb;
    logic [2:0]             pprot;
  } lmg_apb_req_t;

  typedef struct packed {
    logic                   pready;
    logic [ApbDataBits-1:0] prdata;
    logic                   pslverr;
  } lmg_apb_rsp_t;

  // Reduction formats and operations
  typedef enum logic [1:0] {
    FmtFp32  = 2'd0,
    FmtBf16  = 2'd1,
    FmtInt32 = 2'd2,
    FmtRsvd  = 2'd3
  } lmg_fmt_e;

  typedef enum logic [1:0] {
    OpSum  = 2'd0,
    OpMin  = 2'd1,
    OpMax  = 2'd2,
    OpRsvd = 2'd3
  } lmg_op_e;

  // Reduction message header, granule 0 of a reduction message
  typedef struct packed {
    logic [63:0]           reserved;
    logic                  poison;
    logic                  result;
    lmg_op_e               op;
    lmg_fmt_e              fmt;
    logic [RankBits-1:0]   rank;
    logic [ChunkBits-1:0]  chunk;
    logic [ContextBits-1:0] context_id;
    logic [31:0]           checksum;
  } lmg_red_header_t;

  typedef struct packed {
    logic [BlockBits-1:0] block;
    lmg_red_header_t      header;
  } lmg_red_msg_t;

  // Operands of one chunk, red_ctx to red_alu
  typedef struct packed {
    logic [ContextBits-1:0]            context_id;
    logic [ChunkBits-1:0]              chunk;
    lmg_fmt_e                          fmt;
    lmg_op_e                           op;
    logic [2:0]                        ranks;
    logic                              poison;
    logic [31:0]                       checksum_sum;
  } lmg_red_tag_t;

  typedef struct packed {
    logic                              valid;
    lmg_red_tag_t                      tag;
    logic [MaxRanks-1:0][BlockBits-1:0] operand;
  } lmg_alu_req_t;

  typedef struct packed {
    logic                 valid;
    lmg_red_tag_t         tag;
    logic                 check_error;
    logic [BlockBits-1:0] result;
  } lmg_alu_rsp_t;

  // Residue error injection, one beat
  typedef struct packed {
    logic       valid;
    logic [1:0] stage;
    logic [5:0] lane;
  } lmg_alu_inject_t;

  // Link states
  typedef enum logic [2:0] {
    LinkReset    = 3'd0,
    LinkTraining = 3'd1,
    LinkResync   = 3'd2,
    LinkActive   = 3'd3,
    LinkRetrain  = 3'd4
  } lmg_link_e;

  // Link control, lmg_lsm to the link units of one port
  typedef struct packed {
    lmg_link_e state;
    logic      flit_enable;
    logic      data_enable;
    logic      resync;
    logic      rewind;
    logic      reinit;
    logic      peer_engine_mode;
    logic      peer_sec;
  } lmg_link_ctl_t;

  // Core-side register bus, register block to unit register files
  typedef struct packed {
    logic        valid;
    logic        write;
    logic [13:0] addr;
    logic [31:0] wdata;
    logic [3:0]  strb;
  } lmg_reg_req_t;

  typedef struct packed {
    logic        valid;
    logic        error;
    logic [31:0] rdata;
  } lmg_reg_rsp_t;

  // Port control, register block to the units of one port
  typedef struct packed {
    logic                    enable;
    logic                    fec_flag_only;
    logic                    engine_mode;
    logic                    retrain;
    logic [NumVcs-1:0][3:0]  vc_weight;
    logic [15:0]             replay_period;
    logic [7:0]              replay_limit;
    logic [19:0]             heartbeat_period;
    logic [4:0]              error_window_log2;
    logic [15:0]             error_threshold;
    logic [7:0]              lock_loss_run;
    logic [19:0]             training_timeout;
  } lmg_port_ctrl_t;

  // Port events, one-cycle pulses counted by the register block
  typedef struct packed {
    logic training_timeout;
    logic flit_sent;
    logic flit_received;
    logic crc_error;
    logic fec_corrected;
    logic fec_uncorrectable;
    logic tag_error;
    logic duplicate;
    logic out_of_window;
    logic nak_sent;
    logic nak_received;
    logic replay;
    logic go_back_n;
    logic timer_expiry;
    logic retrain;
    logic tkeep_error;
    logic overlength;
    logic framing_error;
    logic lost_message;
    logic vc2_discard;
  } lmg_port_event_t;

  localparam int unsigned NumPortEvents = $bits(lmg_port_event_t);

  // Port status, units of one port to the register block
  typedef struct packed {
    lmg_link_e              link_state;
    logic                   lane_reversed;
    logic                   training_failed;
    logic [NumLanes-1:0][3:0] lane_skew;
    logic                   peer_engine_mode;
    logic                   peer_sec;
    logic [SeqBits-1:0]     tx_ack_point;
    logic [SeqBits-1:0]     rx_release;
  } lmg_port_status_t;

  // Reduction events
  typedef struct packed {
    logic discard;
    logic checksum_error;
    logic residue_error;
    logic poisoned;
    logic result;
  } lmg_red_event_t;

  // Helpers for flit fields
  function automatic lmg_header_t flit_header(input logic [FlitBits-1:0] flit);
    return lmg_header_t'(flit[HeaderBytes*8-1:0]);
  endfunction

  function automatic lmg_desc_t flit_desc(input logic [FlitBits-1:0] flit, input int unsigned slot);
    return lmg_desc_t'(flit[DescOffset*8+slot*$bits(lmg_desc_t)+:$bits(lmg_desc_t)]);
  endfunction

  function automatic logic [GranuleBits-1:0] flit_slot(input logic [FlitBits-1:0] flit,
                                                       input int unsigned slot);
    int unsigned offset;
    offset = (slot < SlotsPerHalf) ? Slot0Offset + slot * GranuleBytes
                                   : Slot7Offset + (slot - SlotsPerHalf) * GranuleBytes;
    return flit[offset*8+:GranuleBits];
  endfunction

  // Count the marked slots of a flit in a balanced tree of sums
  function automatic logic [SlotCountBits-1:0] count_slots(input logic [NumSlots-1:0] mask);
    logic [NumSlots-1:0][SlotCountBits-1:0] sum;
    for (int i = 0; i < NumSlots; i++) begin
      sum[i] = SlotCountBits'(mask[i]);
    end
    for (int d = 1; d < NumSlots; d *= 2) begin
      for (int i = 0; i + d < NumSlots; i += 2 * d) begin
        sum[i] = sum[i] + sum[i+d];
      end
    end
    return sum[0];
  endfunction

  // Expand APB4 byte strobes into a bit mask
  function automatic logic [ApbDataBits-1:0] strobe_mask(input logic [ApbDataBits/8-1:0] strobe);
    logic [ApbDataBits-1:0] mask;
    for (int b = 0; b < ApbDataBits / 8; b++) begin
      mask[8*b+:8] = {8{strobe[b]}};
    end
    return mask;
  endfunction

  // Compare sequence numbers within half the space
  function automatic logic seq_before(input logic [SeqBits-1:0] a, input logic [SeqBits-1:0] b);
    logic [SeqBits-1:0] diff;
    diff = b - a;
    return (diff != '0) && !diff[SeqBits-1];
  endfunction

endpackage
