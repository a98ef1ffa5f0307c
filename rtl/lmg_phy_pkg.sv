// Lamongan-LL lane training definitions

package lmg_phy_pkg;

  import lmg_pkg::*;

  // Each user of this package reads only some of its constants
  /* verilator lint_off UNUSEDPARAM */

  // Training word layout
  localparam int unsigned PatternBits = 128;
  localparam logic [63:0] TrainPattern = 64'hD3A5_6C1E_2B97_F048;
  localparam int unsigned LaneNumBits = 2;
  localparam int unsigned TrainIndexBits = 8;
  localparam int unsigned TrainCrcBits = 32;
  localparam int unsigned TrainCoveredBits = LaneBits - TrainCrcBits;
  localparam logic [31:0] TrainCrcPoly = 32'hEDB8_8320;

  // Restart count and the least time between two restarts of a port. A count comes back after
  // 16 restarts, so TS2 that echoes its earlier use left at least 15 x 32 = 480 cycles before the
  // restart that uses it again. That is longer than the echo delay over channels of up to 200
  // cycles each way.
  localparam int unsigned RestartCountBits = 4;
  localparam int unsigned RestartHoldCycles = 32;

  // Deskew range and status width
  localparam int unsigned MaxSkew = 8;
  localparam int unsigned SkewBits = 4;
  localparam int unsigned DeskewDepth = 8;
  localparam int unsigned DeskewPtrBits = $clog2(DeskewDepth);

  /* verilator lint_on UNUSEDPARAM */

  typedef enum logic {
    Ts1 = 1'b0,
    Ts2 = 1'b1
  } lmg_ts_phase_e;

  typedef logic [RestartCountBits-1:0] lmg_restart_count_t;

  // Training word flags, byte 18 bits 4:0 and byte 19
  typedef struct packed {
    lmg_restart_count_t restart_ack;
    lmg_restart_count_t restart_count;
    logic               engine_mode;
    logic               sec;
    logic               reinit_ack;
    logic               fresh_init;
    lmg_ts_phase_e      phase;
  } lmg_ts_info_t;

  typedef struct packed {
    logic [TrainCrcBits-1:0]   crc;
    logic [63:0]               reserved;
    lmg_restart_count_t        restart_ack;
    lmg_restart_count_t        restart_count;
    logic [2:0]                flags_reserved;
    logic                      engine_mode;
    logic                      sec;
    logic                      reinit_ack;
    logic                      fresh_init;
    lmg_ts_phase_e             phase;
    logic [TrainIndexBits-1:0] index;
    logic [5:0]                lane_reserved;
    logic [LaneNumBits-1:0]    lane;
    logic [PatternBits-1:0]    pattern;
  } lmg_train_word_t;

  // Link state machine to lane adapter
  typedef struct packed {
    logic         tx_enable;
    logic         tx_flits;
    logic         rx_restart;
    logic         rx_deliver;
    lmg_ts_info_t ts;
  } lmg_phy_ctl_t;

  // Lane adapter to link state machine
  typedef struct packed {
    logic                              locked;
    lmg_ts_info_t                      ts;
    logic                              fail;
    logic                              reversed;
    logic [NumLanes-1:0][SkewBits-1:0] skew;
  } lmg_phy_status_t;

  // CRC-32 (reflected 0xEDB88320, init and final XOR all ones) over bytes 0 to 27, bit by bit
  function automatic logic [TrainCrcBits-1:0] train_crc_serial(
      input logic [TrainCoveredBits-1:0] data);
    logic [TrainCrcBits-1:0] crc;
    crc = '1;
    for (int unsigned i = 0; i < TrainCoveredBits; i++) begin
      if (crc[0] ^ data[i]) begin
        crc = (crc >> 1) ^ TrainCrcPoly;
      end else begin
        crc = crc >> 1;
      end
    end
    return ~crc;
  endfunction

  typedef logic [TrainCrcBits-1:0][TrainCoveredBits-1:0] lmg_train_crc_masks_t;

  // Data bits that flip each CRC bit, taken from the serial form at elaboration
  function automatic lmg_train_crc_masks_t train_crc_masks();
    lmg_train_crc_masks_t    masks;
    logic [TrainCrcBits-1:0] flips;
    for (int unsigned i = 0; i < TrainCoveredBits; i++) begin
      flips = train_crc_serial(TrainCoveredBits'(1) << i) ^ train_crc_serial('0);
      for (int unsigned k = 0; k < TrainCrcBits; k++) begin
        masks[k][i] = flips[k];
      end
    end
    return masks;
  endfunction

  localparam logic [TrainCrcBits-1:0] TrainCrcZero = train_crc_serial('0);
  localparam lmg_train_crc_masks_t TrainCrcMasks = train_crc_masks();

  // The CRC is affine in the data. Each bit is therefore formed as one balanced XOR tree,
  // because the serial form maps to a chain about 60 gates deep.
  function automatic logic [TrainCrcBits-1:0] train_crc(input logic [TrainCoveredBits-1:0] data);
    logic [TrainCrcBits-1:0] crc;
    for (int unsigned k = 0; k < TrainCrcBits; k++) begin
      crc[k] = TrainCrcZero[k] ^ (^(data & TrainCrcMasks[k]));
    end
    return crc;
  endfunction

  // Build the training word of one lane
  function automatic lmg_train_word_t train_word(input logic [LaneNumBits-1:0] lane,
                                                 input logic [TrainIndexBits-1:0] index,
                                                 input lmg_ts_info_t info);
    lmg_train_word_t word;
    word = '0;
    word.pattern = {TrainPattern, TrainPattern};
    word.lane = lane;
    word.index = index;
    word.phase = info.phase;
    word.fresh_init = info.fresh_init;
    word.reinit_ack = info.reinit_ack;
    word.sec = info.sec;
    word.engine_mode = info.engine_mode;
    word.restart_count = info.restart_count;
    word.restart_ack = info.restart_ack;
    word.crc = train_crc(word[TrainCoveredBits-1:0]);
    return word;
  endfunction

  // Flags of a training word, which read only bytes 18 and 19
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic lmg_ts_info_t train_info(input lmg_train_word_t word);
    lmg_ts_info_t info;
    info.phase = word.phase;
    info.fresh_init = word.fresh_init;
    info.reinit_ack = word.reinit_ack;
    info.sec = word.sec;
    info.engine_mode = word.engine_mode;
    info.restart_count = word.restart_count;
    info.restart_ack = word.restart_ack;
    return info;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Pattern match alone, which marks a lane word as training
  function automatic logic train_pattern(input logic [PatternBits-1:0] data);
    return data == {TrainPattern, TrainPattern};
  endfunction

  // Pattern, CRC and reserved fields all good
  function automatic logic train_word_ok(input lmg_train_word_t word);
    return train_pattern(word.pattern) && (word.reserved == '0) && (word.flags_reserved == '0) &&
        (word.lane_reserved == '0) && (word.crc == train_crc(word[TrainCoveredBits-1:0]));
  endfunction

endpackage
