// Transmit packer definitions

package lmg_tx_pkg;
  import lmg_pkg::*;

  // Sources: one queue per VC, then the result queue
  localparam int unsigned NumSources = NumVcs + 1;
  localparam int unsigned SourceBits = $clog2(NumSources);
  localparam int unsigned ResultSource = NumVcs;

  // Message and queue sizes
  localparam int unsigned CountBits = $clog2(BeatGranules + 1);
  localparam int unsigned MsgBeats = MaxMsgGranules / BeatGranules;
  localparam int unsigned QueueBeats = MsgBeats + 4;
  localparam int unsigned ResultDepth = 2;
  localparam int unsigned StartCredit = MaxMsgGranules;
  localparam int unsigned WeightBits = 4;

  // Queued beat. A cut entry closes its message without an end mark after its granules, which
  // are none for a framing cut and a whole beat for a cut at 32 granules.
  typedef struct packed {
    lmg_vc_e                                  vc;
    logic                                     som;
    logic                                     eom;
    logic                                     cut;
    logic [CountBits-1:0]                     count;
    logic [BeatGranules-1:0][GranuleBits-1:0] data;
  } lmg_tx_beat_t;

endpackage
