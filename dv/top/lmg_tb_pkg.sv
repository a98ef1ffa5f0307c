// Lamongan-LL top-level testbench classes

`timescale 1ps / 1ps

package lmg_tb_pkg;
  import lmg_pkg::*;

  // Reference arithmetic and CRC in C
  import "DPI-C" function int unsigned lmg_ref_op32(
    input int fmt,
    input int op,
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int lmg_ref_flit_ok(input bit [FlitBits-1:0] flit);
  import "DPI-C" function longint unsigned lmg_ref_crc64(
    input bit [FlitBits-1:0] flit,
    input int nbytes
  );

  // AES-256-GCM reference in C
  import "DPI-C" function void lmg_ref_gcm_seal(
    input bit [255:0] key,
    input bit [95:0] iv,
    input bit [511:0] aad,
    input int aad_len,
    input bit [FlitBits-1:0] pt,
    input int pt_len,
    output bit [FlitBits-1:0] ct,
    output bit [127:0] tag
  );
  import "DPI-C" function int lmg_ref_flit_open(
    input bit [255:0] key,
    input int unsigned salt,
    input longint unsigned ext_seq,
    input int key_slot,
    input bit [FlitBits-1:0] flit,
    output bit [FlitBits-1:0] plain
  );

  // CRC and RS parity rewrite for the channel attacker, RS syndrome check
  import "DPI-C" function void lmg_ref_flit_reseal(inout bit [FlitBits-1:0] flit);
  import "DPI-C" function int lmg_ref_rs_ok(input bit [FlitBits-1:0] flit);

  typedef logic [GranuleBits-1:0] granule_t;
  typedef granule_t granule_q_t[$];
  typedef logic [BlockBits-1:0] block_t;

  localparam logic [15:0] MsgMagic = 16'hA5C3;
  localparam logic [63:0] TrainingPattern = 64'hD3A5_6C1E_2B97_F048;
  localparam int unsigned NumTiles = 2;
  localparam int unsigned NumStreams = NumTiles * NumPorts * NumVcs;

  // Port counters in register order, counter i at 0x040 + 4i
  typedef enum int {
    CntVc2Discard      = 0,
    CntLostMessage     = 1,
    CntFramingError    = 2,
    CntOverlength      = 3,
    CntTkeepError      = 4,
    CntRetrain         = 5,
    CntTimerExpiry     = 6,
    CntGoBackN         = 7,
    CntReplay          = 8,
    CntNakReceived     = 9,
    CntNakSent         = 10,
    CntOutOfWindow     = 11,
    CntDuplicate       = 12,
    CntTagError        = 13,
    CntFecUncorrectable = 14,
    CntFecCorrected    = 15,
    CntCrcError        = 16,
    CntFlitReceived    = 17,
    CntFlitSent        = 18,
    CntTrainingTimeout = 19
  } lmg_counter_e;

  // Failure and progress reporting
  class lmg_tb_log;
    static int unsigned errors;

    static function void fail(string msg);
      errors++;
      $display("[%0t] ERROR %s", $time, msg);
      $fatal(1, msg);
    endfunction

    static function void info(string msg);
      $display("[%0t] %s", $time, msg);
    endfunction
  endclass

  // Small generator with its own stream, so that error seeds leave traffic alone
  class lmg_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 1;
      void'(next());
    endfunction

    function longint unsigned next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int unsigned range(int unsigned lo, int unsigned hi);
      longint unsigned span;
      span = longint'(hi) - longint'(lo) + 1;
      return lo + int'(next() % span);
    endfunction

    function bit chance_ppm(int unsigned ppm);
      if (ppm == 0) return 1'b0;
      return (next() % 1000000) < longint'(ppm);
    endfunction

    function bit chance_pct(int unsigned pct);
      return range(1, 100) <= pct;
    endfunction

    function granule_t granule();
      return {next(), next()};
    endfunction

    function logic [31:0] word();
      return 32'(next() >> 32);
    endfunction
  endclass

  typedef enum int {
    MsgData,
    MsgContribution,
    MsgDiscard
  } lmg_msg_kind_e;

  // One AXI4-Stream message as driven on s_axis
  class lmg_msg;
    static longint unsigned next_id;
    longint unsigned id;
    int src_tile;
    int port;
    lmg_vc_e vc;
    lmg_msg_kind_e kind;
    granule_t payload[$];
    int last_keep_bytes;
    int cut_beats;
    bit orphan;
    bit strict;
    longint accept_cycle;
    bit marked;
    int mark_lag;
    longint mark_cycle;
    bit mark_seen_at_sink;
    longint mark_sink_busy;
    bit start_taken;
    bit start_released;
    bit end_released;
    bit kept_predicted;
    bit lost_predicted;
    int wire_start_slot;
    int wire_seq[$];
    bit delivered;
    bit delivered_error;

    function new();
      id = next_id++;
      wire_start_slot = -1;
      last_keep_bytes = GranuleBytes;
      cut_beats = 0;
      strict = 1'b1;
      accept_cycle = -1;
      kind = MsgData;
    endfunction

    function int full_beats();
      return (payload.size() + BeatGranules - 1) / BeatGranules;
    endfunction

    // Ended by the start beat of the next message instead of TLAST
    function bit start_cut();
      return cut_beats > 0 && cut_beats < full_beats();
    endfunction

    function int beats();
      return start_cut() ? cut_beats : full_beats();
    endfunction

    function int sent_granules();
      return start_cut() ? cut_beats * BeatGranules : payload.size();
    endfunction

    // A message whose 32nd granule arrives without TLAST is cut there as well, so only a
    // message that ends with TLAST within 32 granules is delivered without the error bit
    function bit is_cut();
      return start_cut() || sent_granules() > MaxMsgGranules;
    endfunction

    // Granules the receiver must deliver: cut at the next start or at 32
    function granule_q_t expected();
      granule_q_t g;
      int n;
      n = sent_granules();
      if (n > MaxMsgGranules) n = MaxMsgGranules;
      for (int i = 0; i < n; i++) g.push_back(payload[i]);
      return g;
    endfunction

    // Port counts at s_axis: the start beat that cuts it, or its dropped tail once per message.
    // A start beat among the dropped beats is not counted.
    function int framing_count();
      if (orphan) return beats();
      return int'(start_cut() && sent_granules() <= MaxMsgGranules);
    endfunction

    function int overlength_count();
      return int'(!orphan && sent_granules() > MaxMsgGranules);
    endfunction

    function string describe();
      return $sformatf("msg %0d (tile %0d port %0d vc %0d, %0d granules%s%s)", id, src_tile, port,
                       vc, payload.size(), is_cut() ? ", cut" : "", strict ? "" : ", lossy");
    endfunction
  endclass

  // Key of a data message: tile, port, VC, length and serial from its first granule
  function automatic longint unsigned msg_key(granule_t g);
    return g[111:48];
  endfunction

  // Latency probe fed by the sources, the channel monitors and the sinks
  class lmg_latency_probe;
    bit enable;
    longint accept_cycle[longint unsigned];
    longint arrive_cycle[longint unsigned];
    int tx_samples[$];
    int rx_samples[$];

    function void note_accept(granule_t g, longint cyc);
      if (enable && g[127:112] == MsgMagic) accept_cycle[msg_key(g)] = cyc;
    endfunction

    function void note_flit(granule_t g, longint first_word, int delay);
      longint unsigned key;
      if (!enable || g[127:112] != MsgMagic) return;
      key = msg_key(g);
      if (!accept_cycle.exists(key) || arrive_cycle.exists(key)) return;
      tx_samples.push_back(int'(first_word - accept_cycle[key]));
      arrive_cycle[key] = first_word + longint'(delay);
    endfunction

    function void note_delivery(granule_t g, longint cyc);
      longint unsigned key;
      if (!enable || g[127:112] != MsgMagic) return;
      key = msg_key(g);
      if (!arrive_cycle.exists(key)) return;
      rx_samples.push_back(int'(cyc - arrive_cycle[key]));
      arrive_cycle.delete(key);
    endfunction
  endclass

  // One collective context as set up over APB
  class lmg_red_ctx_cfg;
    int id;
    lmg_fmt_e fmt;
    lmg_op_e op;
    int ranks;
    int rank_port[MaxRanks];
    int slot_base[NumPorts];
    int slot_count[NumPorts];
    int chunks;

    function int rank_on_port(int port);
      for (int r = 0; r < ranks; r++) if (rank_port[r] == port) return r;
      return -1;
    endfunction

    function logic [31:0] cfg_word(bit enable);
      logic [31:0] w;
      w = '0;
      w[0] = enable;
      w[2:1] = fmt;
      w[4:3] = op;
      w[7:5] = 3'(ranks);
      for (int r = 0; r < MaxRanks; r++) w[8+2*r+:2] = 2'(rank_port[r < ranks ? r : 0]);
      return w;
    endfunction
  endclass

  // Reduction reference: contributions, rank-ordered results, per-port result order
  class lmg_red_model;
    lmg_red_ctx_cfg ctx[int];
    block_t blocks[longint unsigned];
    int next_result[NumPorts][int];
    logic [NumPorts-1:0] port_mask;
    longint results_checked;
    int run;
    block_t seen[longint unsigned];
    bit compare_runs;
    bit poison_allowed[int];
    longint poisoned;

    function new();
      port_mask = '1;
    endfunction

    function longint unsigned key(int c, int k, int r);
      return (longint'(c) << 24) | (longint'(k) << 4) | longint'(r);
    endfunction

    // Operand words: mostly well-scaled values, some raw bit patterns and specials
    function logic [15:0] random_bf16(lmg_rng rng);
      int unsigned pick;
      pick = rng.range(1, 100);
      if (pick <= 80) return {rng.word() % 2 == 1, 8'(rng.range(110, 140)), 7'(rng.word())};
      if (pick <= 90) return {rng.word() % 2 == 1, 8'h00, 7'(rng.word())};
      return 16'(rng.word());
    endfunction

    function block_t random_block(lmg_rng rng, lmg_fmt_e fmt);
      block_t b;
      for (int w = 0; w < BlockWords; w++) begin
        int unsigned pick;
        pick = rng.range(1, 100);
        case (fmt)
          FmtFp32: begin
            if (pick <= 80) b[32*w+:32] = {rng.word() % 2 == 1, 8'(rng.range(110, 140)), 23'(rng.word())};
            else if (pick <= 90) b[32*w+:32] = {rng.word() % 2 == 1, 8'h00, 23'(rng.word())};
            else b[32*w+:32] = rng.word();
          end
          FmtBf16: b[32*w+:32] = {random_bf16(rng), random_bf16(rng)};
          default: b[32*w+:32] = rng.word();
        endcase
      end
      return b;
    endfunction

    function void add_context(lmg_red_ctx_cfg cfg, lmg_rng rng);
      ctx[cfg.id] = cfg;
      for (int k = 0; k < cfg.chunks; k++) begin
        for (int r = 0; r < cfg.ranks; r++) blocks[key(cfg.id, k, r)] = random_block(rng, cfg.fmt);
      end
      for (int p = 0; p < NumPorts; p++) next_result[p][cfg.id] = 0;
    endfunction

    function void restart();
      foreach (ctx[c]) for (int p = 0; p < NumPorts; p++) next_result[p][c] = 0;
      run++;
    endfunction

    function logic [31:0] checksum(block_t b);
      logic [31:0] sum;
      sum = '0;
      for (int w = 0; w < BlockWords; w++) sum += b[32*w+:32];
      return sum;
    endfunction

    function block_t fold(lmg_fmt_e fmt, lmg_op_e op, int ranks, block_t operand[MaxRanks]);
      block_t acc;
      acc = operand[0];
      for (int r = 1; r < ranks; r++) begin
        for (int w = 0; w < BlockWords; w++) begin
          acc[32*w+:32] = lmg_ref_op32(int'(fmt), int'(op), acc[32*w+:32], operand[r][32*w+:32]);
        end
      end
      return acc;
    endfunction

    function block_t expected_block(int c, int k);
      block_t operand[MaxRanks];
      lmg_red_ctx_cfg cfg;
      cfg = ctx[c];
      for (int r = 0; r < MaxRanks; r++) operand[r] = r < cfg.ranks ? blocks[key(c, k, r)] : '0;
      return fold(cfg.fmt, cfg.op, cfg.ranks, operand);
    endfunction

    // Contributions sent with a wrong checksum, whose chunks must come back poisoned
    bit bad_checksum[longint unsigned];
    longint poisoned_checked;

    function bit poison_expected(int c, int k);
      for (int r = 0; r < MaxRanks; r++) if (bad_checksum.exists(key(c, k, r))) return 1'b1;
      return 1'b0;
    endfunction

    // Check the header of a poisoned result. Its block is not valid, so it is not compared.
    function void poison_arrived(int port, granule_q_t g, bit err);
      lmg_red_header_t h;
      int c;
      int k;
      h = lmg_red_header_t'(g[0]);
      c = int'(h.context_id);
      k = next_result[port][c];
      if (err) lmg_tb_log::fail($sformatf("poisoned result for context %0d on port %0d has TUSER error", c, port));
      if (!port_mask[port]) lmg_tb_log::fail($sformatf("result on masked port %0d", port));
      if (int'(h.chunk) != (k % (1 << ChunkBits))) begin
        lmg_tb_log::fail($sformatf("port %0d context %0d: result for chunk %0d, expected chunk %0d",
                                   port, c, h.chunk, k));
      end
      if (!h.poison) begin
        lmg_tb_log::fail($sformatf("port %0d context %0d chunk %0d: a contribution had a bad checksum but the result is not poisoned",
                                   port, c, k));
      end
      if (h.rank != '0 || h.fmt != ctx[c].fmt || h.op != ctx[c].op) begin
        lmg_tb_log::fail($sformatf("port %0d context %0d chunk %0d: poisoned result rank %0d format %0d op %0d",
                                   port, c, k, h.rank, h.fmt, h.op));
      end
      next_result[port][c] = k + 1;
      results_checked++;
      poisoned_checked++;
    endfunction

    function granule_q_t contribution(int c, int k, int r);
      granule_q_t g;
      lmg_red_header_t h;
      block_t b;
      b = blocks[key(c, k, r)];
      h = '0;
      h.checksum = checksum(b) + (bad_checksum.exists(key(c, k, r)) ? 32'd1 : 32'd0);
      h.context_id = ContextBits'(c);
      h.chunk = ChunkBits'(k);
      h.rank = RankBits'(r);
      h.fmt = ctx[c].fmt;
      h.op = ctx[c].op;
      g.push_back(granule_t'(h));
      for (int i = 0; i < BlockBytes / GranuleBytes; i++) g.push_back(b[GranuleBits*i+:GranuleBits]);
      return g;
    endfunction

    function bit is_result(granule_q_t g);
      lmg_red_header_t h;
      if (g.size() != RedMsgGranules) return 1'b0;
      h = lmg_red_header_t'(g[0]);
      return h.result && h.reserved == '0;
    endfunction

    function void result_arrived(int port, granule_q_t g, bit err);
      lmg_red_header_t h;
      block_t b;
      block_t want;
      int c;
      int k;
      h = lmg_red_header_t'(g[0]);
      for (int i = 0; i < BlockBytes / GranuleBytes; i++) b[GranuleBits*i+:GranuleBits] = g[1+i];
      c = int'(h.context_id);
      if (err) lmg_tb_log::fail($sformatf("result for context %0d on port %0d has TUSER error", c, port));
      if (!port_mask[port]) lmg_tb_log::fail($sformatf("result on masked port %0d", port));
      if (!ctx.exists(c)) lmg_tb_log::fail($sformatf("result for unknown context %0d", c));
      k = next_result[port][c];
      if (int'(h.chunk) != (k % (1 << ChunkBits))) begin
        lmg_tb_log::fail($sformatf("port %0d context %0d: result for chunk %0d, expected chunk %0d",
                                   port, c, h.chunk, k));
      end
      if (k >= ctx[c].chunks) lmg_tb_log::fail($sformatf("port %0d context %0d: extra result", port, c));
      want = expected_block(c, k);
      if (h.poison && !poison_allowed.exists(c)) lmg_tb_log::fail($sformatf("port %0d context %0d chunk %0d poisoned", port, c, k));
      if (h.rank != '0) lmg_tb_log::fail($sformatf("port %0d context %0d chunk %0d: result rank %0d", port, c, k, h.rank));
      if (h.fmt != ctx[c].fmt || h.op != ctx[c].op) begin
        lmg_tb_log::fail($sformatf("port %0d context %0d chunk %0d: format %0d op %0d, expected %0d %0d",
                                   port, c, k, h.fmt, h.op, ctx[c].fmt, ctx[c].op));
      end
      // A poisoned block is not valid, so only its header is checked
      if (h.poison) begin
        if (h.checksum != checksum(b)) begin
          lmg_tb_log::fail($sformatf("port %0d context %0d chunk %0d: poisoned result checksum %08h, block sums to %08h",
                                     port, c, k, h.checksum, checksum(b)));
        end
        poisoned++;
        next_result[port][c] = k + 1;
        results_checked++;
        return;
      end
      if (b !== want) begin
        for (int w = 0; w < BlockWords; w++) begin
          if (b[32*w+:32] !== want[32*w+:32]) begin
            string ops;
            ops = "";
            for (int r = 0; r < ctx[c].ranks; r++) begin
              ops = {ops, $sformatf(" r%0d=%08h", r, blocks[key(c, k, r)][32*w+:32])};
            end
            lmg_tb_log::fail($sformatf(
                "port %0d context %0d chunk %0d word %0d: got %08h expected %08h (fmt %0d op %0d%s)",
                port, c, k, w, b[32*w+:32], want[32*w+:32], ctx[c].fmt, ctx[c].op, ops));
          end
        end
      end
      if (h.checksum != checksum(want)) begin
        lmg_tb_log::fail($sformatf("port %0d context %0d chunk %0d: checksum %08h expected %08h", port,
                                   c, k, h.checksum, checksum(want)));
      end
      if (compare_runs && port == 0) begin
        longint unsigned seen_key;
        seen_key = key(c, k, 0);
        if (run > 0 && seen.exists(seen_key) && seen[seen_key] !== b) begin
          lmg_tb_log::fail($sformatf("context %0d chunk %0d differs between runs", c, k));
        end
        seen[seen_key] = b;
      end
      next_result[port][c] = k + 1;
      results_checked++;
    endfunction

    function longint next_result_total(int port);
      longint n;
      n = 0;
      foreach (ctx[c]) n += longint'(next_result[port][c]);
      return n;
    endfunction

    function int outstanding();
      int n;
      n = 0;
      foreach (ctx[c]) begin
        for (int p = 0; p < NumPorts; p++) if (port_mask[p]) n += ctx[c].chunks - next_result[p][c];
      end
      return n;
    endfunction
  endclass

  // Accelerator behind one port of tile A: contributions under per-context credits
  class lmg_accel;
    int port;
    lmg_red_model model;
    lmg_rng rng;
    int ctxs[$];
    int rank_of[int];
    int credit[int];
    int next_chunk[int];
    longint hold_until[int];
    int rr;
    longint sent;
    bit enable;
    int depth;

    function new(int port_index, lmg_red_model red_model, longint unsigned seed);
      port = port_index;
      model = red_model;
      rng = new(seed);
      depth = 2;
    endfunction

    function void clear();
      ctxs.delete();
      rank_of.delete();
      credit.delete();
      next_chunk.delete();
      hold_until.delete();
      rr = 0;
    endfunction

    function void add(int c, int rank, int credits, longint start_cycle);
      ctxs.push_back(c);
      rank_of[c] = rank;
      credit[c] = credits;
      next_chunk[c] = 0;
      hold_until[c] = start_cycle;
    endfunction

    function void credit_return(int c);
      if (credit.exists(c)) credit[c]++;
    endfunction

    function lmg_msg next_message(longint cyc);
      int n;
      n = ctxs.size();
      for (int i = 0; i < n; i++) begin
        int c;
        c = ctxs[(rr + i) % n];
        if (credit[c] > 0 && next_chunk[c] < model.ctx[c].chunks && cyc >= hold_until[c]) begin
          lmg_msg m;
          m = new();
          m.src_tile = 0;
          m.port = port;
          m.vc = VcReduction;
          m.kind = MsgContribution;
          m.payload = model.contribution(c, next_chunk[c], rank_of[c]);
          credit[c]--;
          next_chunk[c]++;
          rr = (rr + i + 1) % n;
          sent++;
          return m;
        end
      end
      return null;
    endfunction
  endclass

  typedef class lmg_lost_model;

  // Expected messages per destination tile, port and VC
  class lmg_scoreboard;
    lmg_msg expect_q[NumStreams][$];
    lmg_red_model red;
    lmg_accel accel[NumPorts];
    bit red_active;
    bit lossy;
    longint delivered;
    longint lost;
    longint truncated;
    longint progress;
    longint granules[NumStreams];
    bit track_wire;
    lmg_msg wire_msgs[longint unsigned];
    granule_q_t wire_extra[granule_t];  // contributions outside the model, by header granule
    bit cut_check;
    int cut_idle_limit;
    longint cut_checked;
    longint cut_idle_max;

    function int stream(int tile, int port, int vc);
      return (tile * NumPorts + port) * NumVcs + vc;
    endfunction

    lmg_lost_model lost_model;

    function void accepted(lmg_msg m, longint cyc);
      m.accept_cycle = cyc;
      if (lost_model != null) lost_model.accepted(m);
      if (lossy) m.strict = 1'b0;
      if (track_wire && m.payload.size() > 0 && m.payload[0][127:112] == MsgMagic) wire_msgs[msg_key(m.payload[0])] = m;
      if (m.kind == MsgData) expect_q[stream(1 - m.src_tile, m.port, int'(m.vc))].push_back(m);
      progress++;
    endfunction

    // Make everything in flight droppable, for a reset of one tile
    function void make_lossy();
      lossy = 1'b1;
      foreach (expect_q[s]) foreach (expect_q[s][i]) expect_q[s][i].strict = 1'b0;
    endfunction

    function int outstanding();
      int n;
      n = 0;
      foreach (expect_q[s]) foreach (expect_q[s][i]) if (expect_q[s][i].strict) n++;
      return n;
    endfunction

    function bit same(granule_q_t a, granule_q_t b);
      if (a.size() != b.size()) return 1'b0;
      foreach (a[i]) if (a[i] !== b[i]) return 1'b0;
      return 1'b1;
    endfunction

    function bit prefix(granule_q_t part, granule_q_t whole);
      if (part.size() > whole.size() || part.size() == 0) return 1'b0;
      foreach (part[i]) if (part[i] !== whole[i]) return 1'b0;
      return 1'b1;
    endfunction

    function string first_difference(granule_q_t got, granule_q_t want);
      int n;
      n = got.size() < want.size() ? got.size() : want.size();
      for (int i = 0; i < n; i++) begin
        if (got[i] !== want[i]) return $sformatf("granule %0d got %032h expected %032h", i, got[i], want[i]);
      end
      return $sformatf("length %0d expected %0d", got.size(), want.size());
    endfunction

    // A cut message must leave m_axis within the receive latency of the flit that carries its
    // mark. Cycles in which m_axis holds TVALID for anything count as busy, not as waiting.
    function void check_cut_bound(lmg_msg m, longint cyc, longint sink_busy);
      longint idle;
      if (!m.marked) begin
        lmg_tb_log::fail($sformatf("%s delivered with the error bit, but no flit carried its cut mark", m.describe()));
        return;
      end
      idle = 0;
      if (m.mark_seen_at_sink) idle = (cyc - m.mark_cycle + 1) - (sink_busy - m.mark_sink_busy);
      if (idle > longint'(cut_idle_limit)) begin
        lmg_tb_log::fail($sformatf("%s: last beat %0d idle m_axis cycles after its mark arrived, limit %0d",
                                   m.describe(), idle, cut_idle_limit));
      end
      if (idle > cut_idle_max) cut_idle_max = idle;
      cut_checked++;
    endfunction

    function void deliver(int tile, int port, lmg_vc_e vc, granule_q_t g, bit err, longint cyc,
                          longint sink_busy = 0);
      int s;
      s = stream(tile, port, int'(vc));
      progress++;
      granules[s] += g.size();

      // Route results to the reduction checker
      if (red_active && tile == 0 && vc == VcReduction && red.is_result(g)) begin
        lmg_red_header_t h;
        h = lmg_red_header_t'(g[0]);
        if (red.poison_expected(int'(h.context_id), int'(h.chunk))) red.poison_arrived(port, g, err);
        else red.result_arrived(port, g, err);
        if (accel[port] != null) accel[port].credit_return(int'(h.context_id));
        return;
      end

      while (expect_q[s].size() > 0) begin
        lmg_msg m;
        granule_q_t want;
        bit want_err;
        m = expect_q[s][0];
        want = m.expected();
        want_err = m.is_cut();
        if (same(g, want) && err == want_err) begin
          void'(expect_q[s].pop_front());
          delivered++;
          m.delivered = 1'b1;
          m.delivered_error = err;
          if (m.lost_predicted) lmg_tb_log::fail($sformatf("%s delivered, but its re-initialization dropped it", m.describe()));
          if (cut_check && want_err) check_cut_bound(m, cyc, sink_busy);
          return;
        end
        if (!m.strict) begin
          void'(expect_q[s].pop_front());
          if (m.kept_predicted) lmg_tb_log::fail($sformatf("%s skipped, but its receiver kept it whole at the re-initialization", m.describe()));
          if (err && prefix(g, want)) begin
            truncated++;
            return;
          end
          lost++;
          continue;
        end
        lmg_tb_log::fail($sformatf(
            "tile %0d port %0d vc %0d at cycle %0d: delivered %0d granules%s, expected %s: %s", tile,
            port, vc, cyc, g.size(), err ? " with error" : "", m.describe(), first_difference(g, want)));
      end
      lmg_tb_log::fail($sformatf("tile %0d port %0d vc %0d at cycle %0d: unexpected message of %0d granules, first %032h",
                                 tile, port, vc, cyc, g.size(), g.size() > 0 ? g[0] : '0));
    endfunction

    function void final_check();
      foreach (expect_q[s]) begin
        foreach (expect_q[s][i]) begin
          if (expect_q[s][i].strict) begin
            lmg_tb_log::fail($sformatf("not delivered: %s", expect_q[s][i].describe()));
          end
        end
      end
    endfunction

    // Forget lossy messages that were never delivered
    function void drop_lossy();
      foreach (expect_q[s]) begin
        while (expect_q[s].size() > 0 && !expect_q[s][0].strict) begin
          if (expect_q[s][0].kept_predicted) begin
            lmg_tb_log::fail($sformatf("%s never delivered, but its receiver kept it whole at the re-initialization",
                                       expect_q[s][0].describe()));
          end
          void'(expect_q[s].pop_front());
          lost++;
        end
      end
    endfunction
  endclass

  // Reference of the lost_message counter of every port. The receive side follows the flits that
  // each port takes, releases them in sequence order through the framing rules, and at a
  // re-initialization counts every message whose start it took and whose end it had not
  // released. The transmit side counts the message left open by the last numbered flit, and the
  // messages accepted at s_axis whose start was not yet in a numbered flit and that never reach
  // one later, because the re-initialization dropped them from the packer.
  class lmg_lost_model;
    bit enable;
    longint cyc;
    lmg_msg known[longint unsigned];
    bit taken[NumTiles][NumPorts][1024];
    bit [FlitBits-1:0] taken_flit[NumTiles][NumPorts][1024];
    lmg_msg slot_msg[NumTiles][NumPorts][1024][NumSlots];
    int release_at[NumTiles][NumPorts];
    lmg_msg started[NumTiles][NumPorts][$];
    lmg_msg open_msg[NumTiles][NumPorts][NumVcs];
    int open_len[NumTiles][NumPorts][NumVcs];
    longint last_take[NumTiles][NumPorts];
    lmg_msg tx_pending[NumTiles][NumPorts][longint unsigned];
    lmg_msg tx_dropped[NumTiles][NumPorts][longint unsigned];
    bit tx_open[NumTiles][NumPorts];
    int rx_lost[NumTiles][NumPorts];
    int tx_lost_open[NumTiles][NumPorts];
    int reinits[NumTiles][NumPorts];
    int held_flits[NumTiles][NumPorts];
    int held_starts[NumTiles][NumPorts];
    string unsure[NumTiles][NumPorts];

    // Engine-mode ports pass VC 2 starts to the reduction engine, which keeps them
    bit engine_mode[NumTiles][NumPorts];
    lmg_msg passed[NumTiles][NumPorts][$];
    lmg_msg dropped[NumTiles][NumPorts][$];
    int held_vc2_starts[NumTiles][NumPorts];

    function new();
      for (int t = 0; t < NumTiles; t++) for (int p = 0; p < NumPorts; p++) clear_port(t, p);
    endfunction

    function void clear_rx(int t, int p);
      for (int q = 0; q < 1024; q++) taken[t][p][q] = 1'b0;
      release_at[t][p] = 0;
      started[t][p].delete();
      for (int v = 0; v < NumVcs; v++) begin
        open_msg[t][p][v] = null;
        open_len[t][p][v] = 0;
      end
    endfunction

    function void clear_port(int t, int p);
      clear_rx(t, p);
      tx_pending[t][p].delete();
      tx_dropped[t][p].delete();
      tx_open[t][p] = 1'b0;
      rx_lost[t][p] = 0;
      tx_lost_open[t][p] = 0;
      reinits[t][p] = 0;
      held_flits[t][p] = 0;
      held_starts[t][p] = 0;
      passed[t][p].delete();
      dropped[t][p].delete();
      held_vc2_starts[t][p] = 0;
      unsure[t][p] = "";
      last_take[t][p] = -1000;
    endfunction

    function lmg_msg lookup(granule_t g);
      if (g[127:112] == MsgMagic && known.exists(msg_key(g))) return known[msg_key(g)];
      return null;
    endfunction

    // A data message accepted at s_axis of its source tile
    function void accepted(lmg_msg m);
      if (!enable || m.kind != MsgData || m.payload.size() == 0) return;
      known[msg_key(m.payload[0])] = m;
      tx_pending[m.src_tile][m.port][msg_key(m.payload[0])] = m;
    endfunction

    // A core reset empties the tile and clears its counters
    function void core_reset(int t);
      if (!enable) return;
      for (int p = 0; p < NumPorts; p++) clear_port(t, p);
      foreach (known[k]) if (known[k].src_tile == 1 - t) known[k].kept_predicted = 1'b0;
    endfunction

    // A numbered flit leaves the packer of tile t, port p
    function void numbered(int t, int p, lmg_body_t body);
      bit last_eom;
      bit any;
      if (!enable) return;
      any = 1'b0;
      last_eom = 1'b0;
      for (int s = 0; s < NumSlots; s++) begin
        if (!body.desc[s].valid) continue;
        any = 1'b1;
        last_eom = body.desc[s].eom;
        if (body.desc[s].som && body.slots[s][127:112] == MsgMagic) begin
          longint unsigned k;
          k = msg_key(body.slots[s]);
          if (tx_pending[t][p].exists(k)) tx_pending[t][p].delete(k);
          if (tx_dropped[t][p].exists(k)) tx_dropped[t][p].delete(k);
        end
      end
      if (body.cut.valid) tx_open[t][p] = 1'b0;
      else if (any) tx_open[t][p] = !last_eom;
    endfunction

    // Release one flit through the framing rules of the receiver
    function void release_flit(int t, int p, int seq, bit [FlitBits-1:0] plain);
      lmg_flit_t f;
      lmg_cut_t cut;
      for (int s = 0; s < NumSlots; s++) begin
        lmg_desc_t d;
        int v;
        d = flit_desc(plain, s);
        if (!d.valid) continue;
        v = int'(d.vc);
        if (d.som) begin
          lmg_msg m;
          if (open_msg[t][p][v] != null) open_msg[t][p][v].kept_predicted = 1'b1;
          m = slot_msg[t][p][seq][s];
          m.start_released = 1'b1;
          if (engine_mode[t][p] && v == int'(VcReduction)) begin
            m.kept_predicted = 1'b1;
            passed[t][p].push_back(m);
          end
          open_msg[t][p][v] = m;
          open_len[t][p][v] = 1;
        end else if (open_msg[t][p][v] == null) begin
          continue;
        end else begin
          open_len[t][p][v]++;
        end
        if (d.eom || open_len[t][p][v] == MaxMsgGranules) begin
          open_msg[t][p][v].kept_predicted = 1'b1;
          open_msg[t][p][v].end_released = 1'b1;
          open_msg[t][p][v] = null;
        end
      end
      f = lmg_flit_t'(plain);
      cut = f.cut;
      if (cut.valid && open_msg[t][p][int'(cut.vc)] != null) begin
        open_msg[t][p][int'(cut.vc)].kept_predicted = 1'b1;
        open_msg[t][p][int'(cut.vc)] = null;
      end
    endfunction

    // Tile t, port p took a data flit; plain is the flit as its source sent it
    function void take(int t, int p, int seq, bit [FlitBits-1:0] plain);
      if (!enable) return;
      last_take[t][p] = cyc;
      taken[t][p][seq] = 1'b1;
      taken_flit[t][p][seq] = plain;
      for (int s = 0; s < NumSlots; s++) begin
        lmg_desc_t d;
        lmg_msg m;
        d = flit_desc(plain, s);
        if (!d.valid || !d.som) continue;
        m = lookup(flit_slot(plain, s));
        if (m == null) begin
          m = new();
          m.kind = MsgDiscard;
          m.vc = lmg_vc_e'(d.vc);
          m.payload.push_back(flit_slot(plain, s));
        end
        m.start_taken = 1'b1;
        m.start_released = 1'b0;
        m.end_released = 1'b0;
        m.kept_predicted = 1'b0;
        slot_msg[t][p][seq][s] = m;
        started[t][p].push_back(m);
      end
      while (taken[t][p][release_at[t][p]]) begin
        taken[t][p][release_at[t][p]] = 1'b0;
        release_flit(t, p, release_at[t][p], taken_flit[t][p][release_at[t][p]]);
        release_at[t][p] = (release_at[t][p] + 1) % 1024;
      end
    endfunction

    // VC 2 starts taken by tile t port p and not yet released
    function int held_vc2_now(int t, int p);
      int n;
      n = 0;
      foreach (started[t][p][i]) if (!started[t][p][i].start_released && started[t][p][i].vc == VcReduction) n++;
      return n;
    endfunction

    function void not_sure(int t, int p, string why);
      if (enable && unsure[t][p] == "") unsure[t][p] = why;
    endfunction

    // Re-initialization of tile t, port p
    function void reinit(int t, int p);
      int lost;
      int held;
      int starts;
      if (!enable) return;
      reinits[t][p]++;
      if (cyc - last_take[t][p] < 16) not_sure(t, p, $sformatf("a flit was taken %0d cycles before the re-initialization", cyc - last_take[t][p]));

      // Receive side
      lost = 0;
      starts = 0;
      held_vc2_starts[t][p] = 0;
      foreach (started[t][p][i]) begin
        lmg_msg m;
        m = started[t][p][i];
        if (m.kept_predicted) continue;
        lost++;
        dropped[t][p].push_back(m);
        if (!m.start_released) starts++;
        if (!m.start_released && m.vc == VcReduction) held_vc2_starts[t][p]++;
        m.lost_predicted = m.kind == MsgData;
      end
      held = 0;
      for (int q = 0; q < 1024; q++) held += int'(taken[t][p][q]);
      rx_lost[t][p] += lost;
      held_flits[t][p] = held;
      held_starts[t][p] = starts;
      clear_rx(t, p);

      // Transmit side
      tx_lost_open[t][p] += int'(tx_open[t][p]);
      tx_open[t][p] = 1'b0;
      foreach (tx_pending[t][p][k]) tx_dropped[t][p][k] = tx_pending[t][p][k];
      tx_pending[t][p].delete();
    endfunction

    function int expected(int t, int p);
      return rx_lost[t][p] + tx_lost_open[t][p] + tx_dropped[t][p].size();
    endfunction
  endclass

  // AXI4-Stream source on one s_axis port
  class lmg_axis_source;
    int tile;
    int port;
    lmg_rng rng;
    lmg_scoreboard sb;
    lmg_latency_probe probe;
    lmg_accel accel;
    lmg_msg vcq[NumVcs][$];
    int gen_remaining;
    logic [NumVcs-1:0] gen_vc_mask;
    int gen_len_min;
    int gen_len_max;
    int gen_depth;
    int tkeep_partial_pct;
    int overlength_pct;
    int cut_pct;
    int valid_pct;
    int gap_cycles;
    bit enable;
    lmg_msg cur;
    int beat;
    bit presenting;
    lmg_axis_req_t beat_req;
    longint accepted_msgs;
    longint accepted_beats;
    longint stall_cycles[NumVcs];
    longint vc_wait_cycles[NumVcs];
    logic [3:0] lengths_seen[NumVcs];
    longint idle_until;
    int serial;
    int framing_predicted;
    int overlength_predicted;

    function new(int tile_index, int port_index, longint unsigned seed);
      tile = tile_index;
      port = port_index;
      rng = new(seed);
      gen_vc_mask = '1;
      gen_len_min = 1;
      gen_len_max = MaxMsgGranules;
      gen_depth = 2;
      valid_pct = 100;
      enable = 1'b1;
    endfunction

    function lmg_msg data_message(lmg_vc_e vc, int len);
      lmg_msg m;
      granule_t g;
      m = new();
      m.src_tile = tile;
      m.port = port;
      m.vc = vc;
      g = rng.granule();
      g[127:112] = MsgMagic;
      g[111:104] = 8'(tile);
      g[103:96] = 8'(port);
      g[95:88] = 8'(vc);
      g[87:80] = 8'(len);
      g[79:48] = 32'(serial++);
      m.payload.push_back(g);
      for (int i = 1; i < len; i++) m.payload.push_back(rng.granule());
      return m;
    endfunction

    function void queue_message(lmg_msg m);
      vcq[int'(m.vc)].push_back(m);
    endfunction

    function int queued();
      int n;
      n = 0;
      for (int v = 0; v < NumVcs; v++) n += vcq[v].size();
      return n;
    endfunction

    function void generate_traffic();
      while (gen_remaining > 0 && queued() < gen_depth && gen_vc_mask != '0) begin
        lmg_msg m;
        int v;
        int len;
        do v = rng.range(0, NumVcs - 1); while (!gen_vc_mask[v]);
        len = rng.range(gen_len_min, gen_len_max);
        if (overlength_pct > 0 && rng.chance_pct(overlength_pct)) len = rng.range(MaxMsgGranules + 1, 40);
        m = data_message(lmg_vc_e'(v), len);
        if (tkeep_partial_pct > 0 && rng.chance_pct(tkeep_partial_pct)) m.last_keep_bytes = rng.range(1, GranuleBytes - 1);
        if (cut_pct > 0 && gen_remaining > 1 && m.full_beats() > 1 && rng.chance_pct(cut_pct)) begin
          m.cut_beats = rng.range(1, m.full_beats() - 1);
        end
        queue_message(m);
        gen_remaining--;
      end
    endfunction

    function lmg_axis_req_t build_beat(lmg_msg m, int b);
      lmg_axis_req_t r;
      bit last;
      r = '0;
      r.tvalid = 1'b1;
      last = !m.start_cut() && b == m.full_beats() - 1;
      for (int i = 0; i < BeatGranules; i++) begin
        int gi;
        gi = b * BeatGranules + i;
        if (gi < m.payload.size()) begin
          r.tdata[GranuleBits*i+:GranuleBits] = m.payload[gi];
          r.tkeep[GranuleBytes*i+:GranuleBytes] = '1;
          if (last && gi == m.payload.size() - 1 && m.last_keep_bytes < GranuleBytes) begin
            r.tkeep[GranuleBytes*i+:GranuleBytes] = 16'((1 << m.last_keep_bytes) - 1);
          end
        end else begin
          r.tdata[GranuleBits*i+:GranuleBits] = rng.granule();
        end
      end
      r.tlast = last;
      r.tuser[TuserVcLsb+:2] = m.vc;
      r.tuser[TuserStart] = b == 0 && !m.orphan;
      return r;
    endfunction

    // Drop the message in progress, for a reset of this tile
    function void abort();
      cur = null;
      presenting = 1'b0;
    endfunction

    // Drop everything queued; the tile behind is reset, which clears its counters
    function void flush();
      abort();
      for (int v = 0; v < NumVcs; v++) vcq[v].delete();
      gen_remaining = 0;
      framing_predicted = 0;
      overlength_predicted = 0;
    endfunction

    function void step(longint cyc, logic [NumVcs-1:0] vc_ready, lmg_axis_rsp_t rsp,
                       output lmg_axis_req_t req);
      if (accel != null && accel.enable && vcq[VcReduction].size() < accel.depth) begin
        lmg_msg m;
        m = accel.next_message(cyc);
        if (m != null) queue_message(m);
      end
      generate_traffic();

      // Complete the beat on the bus
      if (presenting) begin
        if (rsp.tready === 1'b1) begin
          accepted_beats++;
          if (beat == 0) begin
            case (cur.payload.size())
              1: lengths_seen[int'(cur.vc)][0] = 1'b1;
              8: lengths_seen[int'(cur.vc)][1] = 1'b1;
              9: lengths_seen[int'(cur.vc)][2] = 1'b1;
              32: lengths_seen[int'(cur.vc)][3] = 1'b1;
              default: ;
            endcase
            sb.accepted(cur, cyc);
            if (probe != null) probe.note_accept(cur.payload[0], cyc);
            accepted_msgs++;
            framing_predicted += cur.framing_count();
            overlength_predicted += cur.overlength_count();
          end
          beat++;
          presenting = 1'b0;
          if (beat == cur.beats()) begin
            cur = null;
            idle_until = cyc + longint'(gap_cycles);
          end
        end else begin
          stall_cycles[int'(cur.vc)]++;
        end
      end

      // Pick a message only on a VC that can take it whole
      if (!presenting && enable && cyc >= idle_until) begin
        if (cur == null) begin
          int eligible[$];
          for (int v = 0; v < NumVcs; v++) begin
            if (vcq[v].size() > 0 && vc_ready[v] === 1'b1) eligible.push_back(v);
            if (vcq[v].size() > 0 && vc_ready[v] !== 1'b1) vc_wait_cycles[v]++;
          end
          if (eligible.size() > 0) begin
            cur = vcq[eligible[rng.range(0, eligible.size() - 1)]].pop_front();
            beat = 0;
          end
        end
        if (cur != null && rng.chance_pct(valid_pct)) begin
          beat_req = build_beat(cur, beat);
          presenting = 1'b1;
        end
      end
      req = presenting ? beat_req : '0;
    endfunction
  endclass

  // AXI4-Stream sink on one m_axis port
  class lmg_axis_sink;
    int tile;
    int port;
    lmg_rng rng;
    lmg_scoreboard sb;
    lmg_latency_probe probe;
    int ready_pct;
    logic [NumVcs-1:0] vc_force_low;
    int vc_toggle_ppm;
    int vc_slack;
    bit quiet;
    bit tready;
    logic [NumVcs-1:0] vc_ready;
    longint vc_last_high[NumVcs];
    bit in_msg;
    bit seen_first;
    lmg_vc_e vc;
    granule_q_t g;
    longint first_cycle;
    bit pending;
    lmg_axis_req_t pending_req;
    longint beats;
    longint messages;
    longint busy_cycles;
    lmg_msg mark_watch[$];

    function new(int tile_index, int port_index, longint unsigned seed);
      tile = tile_index;
      port = port_index;
      rng = new(seed);
      ready_pct = 100;
      vc_force_low = '0;
      vc_slack = 4;
      vc_ready = '1;
    endfunction

    function void reset_state();
      in_msg = 1'b0;
      seen_first = 1'b0;
      pending = 1'b0;
      g.delete();
    endfunction

    function int keep_granules(logic [BeatBytes-1:0] keep);
      logic [BeatBytes-1:0] ones;
      ones = '1;
      for (int k = 1; k <= BeatGranules; k++) begin
        if (keep == (ones >> (BeatBytes - k * GranuleBytes))) return k;
      end
      return -1;
    endfunction

    function void accept(lmg_axis_req_t req, longint cyc);
      int n;
      beats++;
      if (!in_msg) begin
        if (req.tuser[TuserStart] !== 1'b1) begin
          lmg_tb_log::fail($sformatf("tile %0d m_axis %0d: first beat without TUSER start", tile, port));
        end
        in_msg = 1'b1;
        vc = lmg_vc_e'(req.tuser[TuserVcLsb+:2]);
        g.delete();
      end else begin
        if (req.tuser[TuserStart] === 1'b1) begin
          lmg_tb_log::fail($sformatf("tile %0d m_axis %0d: TUSER start inside a message", tile, port));
        end
        if (req.tuser[TuserVcLsb+:2] != vc) begin
          lmg_tb_log::fail($sformatf("tile %0d m_axis %0d: VC changed inside a message", tile, port));
        end
      end
      if (!req.tlast && req.tkeep != '1) begin
        lmg_tb_log::fail($sformatf("tile %0d m_axis %0d: TKEEP %h not all ones before TLAST", tile, port, req.tkeep));
      end
      n = keep_granules(req.tkeep);
      if (n < 0) lmg_tb_log::fail($sformatf("tile %0d m_axis %0d: TKEEP %h not whole granules from byte 0", tile, port, req.tkeep));
      if (req.tuser[TuserError] && !req.tlast) begin
        lmg_tb_log::fail($sformatf("tile %0d m_axis %0d: TUSER error before TLAST", tile, port));
      end
      for (int i = 0; i < n; i++) g.push_back(req.tdata[GranuleBits*i+:GranuleBits]);
      if (g.size() > MaxMsgGranules) begin
        lmg_tb_log::fail($sformatf("tile %0d m_axis %0d: message longer than %0d granules", tile, port, MaxMsgGranules));
      end
      if (req.tlast) begin
        messages++;
        if (probe != null) probe.note_delivery(g[0], first_cycle);
        sb.deliver(tile, port, vc, g, req.tuser[TuserError], cyc, busy_cycles);
        in_msg = 1'b0;
        seen_first = 1'b0;
      end
    endfunction

    function void step(longint cyc, bit rst_n, lmg_axis_req_t req, output lmg_axis_rsp_t rsp,
                       output logic [NumVcs-1:0] vcr);
      // Note how busy m_axis has been when the flit with a cut mark reaches this tile
      while (mark_watch.size() > 0 && mark_watch[0].mark_cycle <= cyc) begin
        lmg_msg m;
        m = mark_watch.pop_front();
        m.mark_seen_at_sink = 1'b1;
        m.mark_sink_busy = busy_cycles;
      end
      if (req.tvalid === 1'b1) busy_cycles++;
      if (!rst_n || quiet) begin
        reset_state();
      end else begin
        if (pending && (req.tvalid !== 1'b1 || req != pending_req)) begin
          lmg_tb_log::fail($sformatf("tile %0d m_axis %0d: beat withdrawn or changed before TREADY", tile, port));
        end
        if (req.tvalid === 1'b1) begin
          // A message may start only while the crossbar offers its VC
          if (!in_msg && !seen_first) begin
            int v;
            v = int'(req.tuser[TuserVcLsb+:2]);
            if (cyc - vc_last_high[v] > longint'(vc_slack)) begin
              lmg_tb_log::fail($sformatf("tile %0d m_axis %0d: message started on VC %0d, m_vc_ready low for %0d cycles",
                                         tile, port, v, cyc - vc_last_high[v]));
            end
            first_cycle = cyc;
            seen_first = 1'b1;
          end
          if (tready) begin
            accept(req, cyc);
            pending = 1'b0;
          end else begin
            pending = 1'b1;
            pending_req = req;
          end
        end
      end

      // Record the VC offers seen at this edge, then draw the next ones
      for (int v = 0; v < NumVcs; v++) if (vc_ready[v]) vc_last_high[v] = cyc;
      tready = rng.chance_pct(ready_pct);
      for (int v = 0; v < NumVcs; v++) begin
        if (vc_force_low[v]) vc_ready[v] = 1'b0;
        else if (vc_toggle_ppm > 0) begin
          if (rng.chance_ppm(vc_toggle_ppm)) vc_ready[v] = !vc_ready[v];
        end else vc_ready[v] = 1'b1;
      end
      rsp.tready = tready;
      vcr = vc_ready;
    endfunction
  endclass

  // Flit seen by a channel monitor
  typedef struct packed {
    longint      first_cycle;
    longint      second_cycle;
    lmg_header_t header;
    logic        destroyed;
    logic        flipped;
    logic [NumVcs-1:0][3:0] ends;  // messages that end in the flit, per VC
  } lmg_flit_rec_t;

  // (key, IV) reuse check for the security build: one ciphertext per pair over the run
  class lmg_iv_tracker;
    longint unsigned used[string];
    longint pairs;
    longint resends;

    function void note(string where, logic [255:0] key, logic [31:0] salt, longint unsigned ext_seq,
                       longint unsigned body_hash);
      string k;
      k = $sformatf("%064h/%08h/%016h", key, salt, ext_seq);
      if (used.exists(k)) begin
        if (used[k] != body_hash) begin
          lmg_tb_log::fail($sformatf("%s: IV with extended sequence %0d reused under one key for other ciphertext",
                                     where, ext_seq));
        end
        resends++;
        return;
      end
      used[k] = body_hash;
      pairs++;
    endfunction
  endclass

  // One direction of one port between the tiles
  class lmg_channel;
    string name;
    int src_tile;
    int port;
    lmg_rng rng;
    int delay;
    int skew[NumLanes];
    bit reverse;
    int unsigned bit_flip_ppm;
    int unsigned burst_ppm;
    int burst_bytes;
    int unsigned drop_ppm;
    int unsigned bubble_ppm;
    int unsigned flit_error_ppm;
    int unsigned flit_flip_ppm;
    int max_extra;
    int corrupt_left;
    int destroy_left;
    logic [LaneBits-1:0] qd[NumLanes][$];
    bit qv[NumLanes][$];
    int extra[NumLanes];
    bit have_prev;
    logic [HalfBits-1:0] prev_half;
    longint prev_cycle;
    bit locked;
    bit expect_second;
    bit cur_destroy;
    bit cur_flip;
    longint flits;
    longint data_flits;
    longint null_flits;
    longint destroyed;
    longint destroyed_data;
    longint flipped;
    longint naks;
    longint lock_events;
    longint bubbles;
    longint bit_flips;
    longint bursts;
    longint drops;
    bit log_enable;
    lmg_flit_rec_t log[$];
    lmg_latency_probe probe;
    lmg_iv_tracker iv;
    lmg_scoreboard sb;
    bit key_valid[2];
    logic [255:0] key[2];
    logic [31:0] salt[2];
    longint ext_top;
    int rekey_state;
    longint rekey_nulls;
    longint sealed_flits;
    longint wire_messages;
    bit wire_open;
    lmg_vc_e wire_vc;
    granule_q_t wire_g;
    bit cut_watch;
    lmg_axis_sink peer_sink;
    int cut_next_seq;
    bit cut_open[NumVcs];
    lmg_msg cut_msg[NumVcs];
    int cut_last_seq[NumVcs];
    lmg_cut_t cut_sent[int];
    longint marks[2];
    longint marks_replayed;
    longint unmarked_cuts;
    bit [FlitBits-1:0] plain_of[int];

    function new(int tile_index, int port_index, longint unsigned seed);
      src_tile = tile_index;
      port = port_index;
      name = $sformatf("%s->%s port %0d", src_tile == 0 ? "A" : "B", src_tile == 0 ? "B" : "A", port);
      rng = new(seed);
      delay = 16;
      burst_bytes = 4;
      max_extra = 8;
      ext_top = -1;
      cut_next_seq = -1;
    endfunction

    // Follow messages through new data flits and tie each cut mark to the message it ends
    function void watch_cuts(lmg_flit_t f, logic [FlitBits-1:0] plain, longint c1);
      int seq;
      lmg_cut_t mark;
      seq = int'(f.header.seq);
      mark = f.cut;

      // A replay carries the mark of its first transmission
      if (cut_next_seq >= 0 && seq != cut_next_seq) begin
        if (cut_sent.exists(seq) && cut_sent[seq] != mark) begin
          lmg_tb_log::fail($sformatf("%s: replay of seq %0d carries cut mark %0h, first sent with %0h",
                                     name, seq, mark, cut_sent[seq]));
        end
        if (mark.valid) marks_replayed++;
        return;
      end
      cut_next_seq = (seq + 1) % (1 << SeqBits);
      cut_sent[seq] = mark;

      for (int s = 0; s < NumSlots; s++) begin
        lmg_desc_t d;
        granule_t g;
        d = f.desc[s];
        if (!d.valid) continue;
        g = flit_slot(plain, s);
        if (d.som) begin
          if (cut_open[d.vc] && cut_msg[d.vc] != null && cut_msg[d.vc].is_cut()) unmarked_cuts++;
          cut_open[d.vc] = 1'b1;
          cut_msg[d.vc] = null;
          if (g[127:112] == MsgMagic && sb.wire_msgs.exists(msg_key(g))) cut_msg[d.vc] = sb.wire_msgs[msg_key(g)];
          if (cut_msg[d.vc] != null) cut_msg[d.vc].wire_start_slot = s;
        end

        // Note the flit of every granule of a known message
        if (cut_open[d.vc] && cut_msg[d.vc] != null) cut_msg[d.vc].wire_seq.push_back(seq);
        cut_last_seq[d.vc] = seq;
        if (d.eom) cut_open[d.vc] = 1'b0;
      end
      if (!mark.valid) return;

      // The mark ends the open message of its VC, sent in the flit of its last granule or the next
      if (!cut_open[mark.vc] || cut_msg[mark.vc] == null) begin
        lmg_tb_log::fail($sformatf("%s: seq %0d carries a cut mark for VC %0d with no known message open",
                                   name, seq, mark.vc));
        return;
      end
      begin
        lmg_msg m;
        int lag;
        m = cut_msg[mark.vc];
        lag = (seq - cut_last_seq[mark.vc] + (1 << SeqBits)) % (1 << SeqBits);
        if (!m.is_cut()) lmg_tb_log::fail($sformatf("%s: seq %0d marks %s as cut", name, seq, m.describe()));
        if (lag > 1) lmg_tb_log::fail($sformatf("%s: cut mark of %s %0d flits after its last granule", name, m.describe(), lag));
        else marks[lag]++;
        m.marked = 1'b1;
        m.mark_lag = lag;
        m.mark_cycle = c1 + longint'(delay + extra[0]);
        if (peer_sink != null) peer_sink.mark_watch.push_back(m);
        cut_open[mark.vc] = 1'b0;
        cut_msg[mark.vc] = null;
      end
    endfunction

    // Transmit key of the source tile as software loaded it; a new life restarts the sequence
    function void load_key(bit slot, logic [255:0] new_key, logic [31:0] new_salt, bit new_life);
      key[slot] = new_key;
      salt[slot] = new_salt;
      key_valid[slot] = 1'b1;
      if (new_life) begin
        ext_top = -1;
        wire_open = 1'b0;
        wire_g.delete();
      end
      rekey_state = 0;
    endfunction

    // Flits of the old life may still leave under the old key, but none after the relock until the reload
    function void note_core_reset();
      rekey_state = 1;
    endfunction

    // Extended sequence nearest to the highest one sent, since replays stay within the window
    function longint ext_sequence(int seq);
      longint e;
      if (ext_top < 0) return longint'(seq);
      e = (ext_top & ~longint'(1023)) | longint'(seq);
      if (e > ext_top + 512) e -= 1024;
      else if (e + 512 < ext_top) e += 1024;
      return e;
    endfunction

    function string where(int seq, longint e);
      return $sformatf("%s seq %0d (E %0d)", name, seq, e);
    endfunction

    // Compare one decrypted message with what the sources or the reduction model sent
    function void wire_close(bit partial);
      granule_t g0;
      g0 = wire_g[0];
      wire_messages++;
      wire_open = 1'b0;
      if (g0[127:112] == MsgMagic && sb.wire_msgs.exists(msg_key(g0))) begin
        lmg_msg m;
        granule_q_t want;
        m = sb.wire_msgs[msg_key(g0)];
        want = m.expected();
        if (m.vc != wire_vc) lmg_tb_log::fail($sformatf("%s: %s decrypted on VC %0d", name, m.describe(), wire_vc));
        foreach (wire_g[i]) begin
          if (i >= want.size()) begin
            if (!m.is_cut()) lmg_tb_log::fail($sformatf("%s: %s decrypted with %0d granules", name, m.describe(), wire_g.size()));
            break;
          end
          if (wire_g[i] !== want[i]) begin
            lmg_tb_log::fail($sformatf("%s: %s decrypted granule %0d %032h expected %032h", name, m.describe(), i,
                                       wire_g[i], want[i]));
          end
        end
        if (!partial && !m.is_cut() && wire_g.size() != want.size()) begin
          lmg_tb_log::fail($sformatf("%s: %s ended after %0d granules", name, m.describe(), wire_g.size()));
        end
        if (!partial) sb.wire_msgs.delete(msg_key(g0));
        return;
      end
      if (wire_vc == VcReduction && sb.red != null && wire_g.size() == RedMsgGranules) begin
        lmg_red_header_t h;
        int c;
        h = lmg_red_header_t'(g0);
        c = int'(h.context_id);
        if (sb.red.ctx.exists(c) && !h.result &&
            sb.red.blocks.exists(sb.red.key(c, int'(h.chunk), int'(h.rank)))) begin
          granule_q_t want;
          want = sb.red.contribution(c, int'(h.chunk), int'(h.rank));
          foreach (want[i]) begin
            if (wire_g[i] !== want[i]) begin
              lmg_tb_log::fail($sformatf("%s: contribution context %0d chunk %0d rank %0d decrypted granule %0d %032h expected %032h",
                                         name, c, h.chunk, h.rank, i, wire_g[i], want[i]));
            end
          end
          return;
        end
        if (sb.red.ctx.exists(c) && h.result && int'(h.chunk) < sb.red.ctx[c].chunks) begin
          block_t want;
          want = sb.red.expected_block(c, int'(h.chunk));
          for (int i = 0; i < BlockBytes / GranuleBytes; i++) begin
            if (wire_g[1+i] !== want[GranuleBits*i+:GranuleBits]) begin
              lmg_tb_log::fail($sformatf("%s: result context %0d chunk %0d decrypted granule %0d %032h expected %032h",
                                         name, c, h.chunk, 1 + i, wire_g[1+i], want[GranuleBits*i+:GranuleBits]));
            end
          end
          return;
        end
      end
      if (wire_vc == VcReduction && sb.wire_extra.exists(g0)) begin
        granule_q_t want;
        want = sb.wire_extra[g0];
        if (wire_g.size() != want.size()) begin
          lmg_tb_log::fail($sformatf("%s: extra contribution %032h decrypted with %0d granules", name, g0,
                                     wire_g.size()));
        end
        foreach (want[i]) begin
          if (wire_g[i] !== want[i]) begin
            lmg_tb_log::fail($sformatf("%s: extra contribution %032h decrypted granule %0d %032h expected %032h",
                                       name, g0, i, wire_g[i], want[i]));
          end
        end
        return;
      end
      lmg_tb_log::fail($sformatf("%s: decrypted message of %0d granules on VC %0d matches nothing sent, first %032h",
                                 name, wire_g.size(), wire_vc, g0));
    endfunction

    // Open a sealed data flit with the reference, check its tag, IV use and plaintext
    function void check_sealed(logic [FlitBits-1:0] flit, lmg_header_t h, output bit [FlitBits-1:0] plain);
      logic [FlitBits-1:0] body;
      longint e;
      bit fresh;
      e = ext_sequence(int'(h.seq));
      if (rekey_state == 2) begin
        lmg_tb_log::fail($sformatf("%s: data flit after the re-initialization before new keys were loaded", where(int'(h.seq), e)));
      end
      if (!key_valid[h.key_slot]) lmg_tb_log::fail($sformatf("%s: data flit under key slot %0d, which holds no key", where(int'(h.seq), e), h.key_slot));
      if (flit_desc(flit, TagSlot) != '0) lmg_tb_log::fail($sformatf("%s: descriptor 13 %0h not zero", where(int'(h.seq), e), flit_desc(flit, TagSlot)));
      if (e < 0) lmg_tb_log::fail($sformatf("%s: sequence before the start of the link", where(int'(h.seq), e)));
      fresh = e > ext_top;
      if (fresh && e != ext_top + 1) lmg_tb_log::fail($sformatf("%s: new data flit after E %0d", where(int'(h.seq), e), ext_top));

      // Same (key, IV) must carry the same ciphertext, a replay included
      body = flit;
      body[HeaderBytes*8-1:0] = '0;
      iv.note(where(int'(h.seq), e), key[h.key_slot], salt[h.key_slot], longint'(e), lmg_ref_crc64(body, CrcOffset));

      if (lmg_ref_flit_open(key[h.key_slot], int'(salt[h.key_slot]), longint'(e), int'(h.key_slot), flit, plain) == 0) begin
        lmg_tb_log::fail($sformatf("%s: GCM tag does not verify under key slot %0d", where(int'(h.seq), e), h.key_slot));
      end
      sealed_flits++;
      if (!fresh) return;
      ext_top = e;

      // Rebuild messages from the new flits only, a replay carries the same plaintext
      for (int s = 0; s < TagSlot; s++) begin
        lmg_desc_t d;
        d = flit_desc(flit, s);
        if (!d.valid) continue;
        if (d.som) begin
          if (wire_open) wire_close(1'b1);
          wire_open = 1'b1;
          wire_vc = d.vc;
          wire_g.delete();
        end else if (!wire_open) begin
          lmg_tb_log::fail($sformatf("%s: slot %0d continues a message that never started", where(int'(h.seq), e), s));
        end else if (d.vc != wire_vc) begin
          lmg_tb_log::fail($sformatf("%s: slot %0d on VC %0d inside a message of VC %0d", where(int'(h.seq), e), s, d.vc, wire_vc));
        end
        wire_g.push_back(flit_slot(plain, s));
        if (d.eom) wire_close(1'b0);
      end
    endfunction

    function void reseed(longint unsigned seed);
      rng = new(seed);
    endfunction

    function void clear_faults();
      bit_flip_ppm = 0;
      burst_ppm = 0;
      drop_ppm = 0;
      bubble_ppm = 0;
      flit_error_ppm = 0;
      flit_flip_ppm = 0;
      corrupt_left = 0;
      destroy_left = 0;
      block_flits = 1'b0;
    endfunction

    // Empty the lines; call only while the link is held down
    function void configure(int new_delay, int new_skew[NumLanes], bit new_reverse);
      delay = new_delay < 1 ? 1 : new_delay;
      foreach (skew[l]) skew[l] = new_skew[l];
      reverse = new_reverse;
      for (int l = 0; l < NumLanes; l++) begin
        qd[l].delete();
        qv[l].delete();
        extra[l] = 0;
      end
      have_prev = 1'b0;
      locked = 1'b0;
    endfunction

    function int max_skew();
      int m;
      m = 0;
      foreach (skew[l]) if (skew[l] > m) m = skew[l];
      return m;
    endfunction

    function void record(logic [FlitBits-1:0] flit, longint c1, longint c2);
      lmg_header_t h;
      lmg_flit_rec_t rec;
      bit [FlitBits-1:0] plain;
      h = flit_header(flit);
      flits++;
      if (h.data) data_flits++;
      else null_flits++;
      if (cur_destroy) begin
        destroyed++;
        if (h.data) destroyed_data++;
      end
      if (cur_flip) flipped++;
      if (h.ack_type == AckNak) naks++;
      if (log_enable) begin
        rec.first_cycle = c1;
        rec.second_cycle = c2;
        rec.header = h;
        rec.destroyed = cur_destroy;
        rec.flipped = cur_flip;
        rec.ends = '0;
        for (int s = 0; s < NumSlots; s++) begin
          lmg_desc_t d;
          d = flit_desc(flit, s);
          if (h.data && d.valid && d.eom) rec.ends[d.vc] = rec.ends[d.vc] + 4'd1;
        end
        log.push_back(rec);
      end
      if (h.data && slot_watch) watch_slot(h, c1);
      if (h.data && iv != null) check_sealed(flit, h, plain);
      else plain = flit;
      if (h.data) plain_of[int'(h.seq)] = plain;
      if (h.data && cut_watch) watch_cuts(lmg_flit_t'(flit), plain, c1);
      if (h.data && probe != null && probe.enable) begin
        for (int s = 0; s < NumSlots; s++) begin
          lmg_desc_t d;
          d = flit_desc(flit, s);
          if (d.valid && d.som) probe.note_flit(flit_slot(plain, s), c1, delay + extra[0]);
        end
      end
      if (!h.data && rekey_state == 2) rekey_nulls++;
      cur_destroy = 1'b0;
      cur_flip = 1'b0;
    endfunction

    // Find flit phase from the CRC and damage chosen flits in their first half
    function void monitor(longint cyc, logic [NumLanes-1:0][LaneBits-1:0] in_data,
                          logic [NumLanes-1:0] in_valid,
                          inout logic [NumLanes-1:0][LaneBits-1:0] d);
      logic [HalfBits-1:0] half;
      if (in_valid !== '1) return;
      half = in_data;
      if (have_prev && (!locked || expect_second)) begin
        if (lmg_ref_flit_ok({half, prev_half}) != 0) begin
          if (!locked) begin
            lock_events++;
            if (rekey_state == 1) rekey_state = 2;
          end
          locked = 1'b1;
          if (attack_left > 0) attack_flit({half, prev_half}, prev_cycle, d);
          record({half, prev_half}, prev_cycle, cyc);
        end else begin
          locked = 1'b0;
          cur_destroy = 1'b0;
          cur_flip = 1'b0;
        end
        expect_second = 1'b0;
      end else if (locked) begin
        expect_second = 1'b1;
        cur_destroy = directed_destroy(lmg_header_t'(half[$bits(lmg_header_t)-1:0])) |
                      (pattern_next() || destroy_left > 0 || rng.chance_ppm(flit_error_ppm));
        if (destroy_left > 0) destroy_left--;
        if (cur_destroy) begin
          // Hit all four codewords four times, beyond what RS(64,62) corrects
          for (int b = 0; b < 16; b++) d[1][8*b+:8] ^= 8'(rng.range(1, 255));
        end else if (rng.chance_ppm(flit_flip_ppm)) begin
          int lane;
          int bit_index;
          lane = rng.range(0, NumLanes - 1);
          bit_index = rng.range(0, LaneBits - 1);
          d[lane][bit_index] = !d[lane][bit_index];
          cur_flip = 1'b1;
        end
      end
      prev_half = half;
      prev_cycle = cyc;
      have_prev = 1'b1;
    endfunction

    function void step(longint cyc, logic [NumLanes-1:0][LaneBits-1:0] in_data,
                       logic [NumLanes-1:0] in_valid,
                       output logic [NumLanes-1:0][LaneBits-1:0] out_data,
                       output logic [NumLanes-1:0] out_valid);
      logic [NumLanes-1:0][LaneBits-1:0] d;
      logic [NumLanes-1:0] v;
      logic [NumLanes-1:0][LaneBits-1:0] line_data;
      logic [NumLanes-1:0] line_valid;
      bit bubble;
      d = in_data;
      v = in_valid;
      monitor(cyc, in_data, in_valid, d);
      link_cut(in_valid, v);
      block_flit_words(v, d);

      // Damage lane words
      for (int l = 0; l < NumLanes; l++) begin
        if (v[l] !== 1'b1) continue;
        if (corrupt_left > 0) d[l] = {rng.next(), rng.next(), rng.next(), rng.next()};
        if (rng.chance_ppm(bit_flip_ppm)) begin
          int bit_index;
          bit_index = rng.range(0, LaneBits - 1);
          d[l][bit_index] = !d[l][bit_index];
          bit_flips++;
        end
        if (rng.chance_ppm(burst_ppm)) begin
          int start;
          start = rng.range(0, LaneBits / 8 - burst_bytes);
          for (int b = 0; b < burst_bytes; b++) d[l][8*(start+b)+:8] ^= 8'(rng.range(1, 255));
          bursts++;
        end
        if (rng.chance_ppm(drop_ppm)) begin
          v[l] = 1'b0;
          drops++;
        end
      end
      if (corrupt_left > 0) corrupt_left--;

      // Delay each lane by d plus its skew, with bubbles on all lanes at once
      bubble = 1'b0;
      if (bubble_ppm > 0 && rng.chance_ppm(bubble_ppm)) begin
        bubble = 1'b1;
        foreach (extra[l]) if (extra[l] >= max_extra) bubble = 1'b0;
      end
      if (bubble) bubbles++;
      for (int l = 0; l < NumLanes; l++) begin
        qd[l].push_back(d[l]);
        qv[l].push_back(v[l] === 1'b1);
        if (bubble) extra[l]++;
        line_data[l] = '0;
        line_valid[l] = 1'b0;
        if (qd[l].size() > delay - 1 + skew[l] + extra[l]) begin
          line_data[l] = qd[l].pop_front();
          line_valid[l] = qv[l].pop_front();
          // Let an idle word absorb an earlier bubble
          if (!line_valid[l] && extra[l] > 0 && qd[l].size() > 0) begin
            extra[l]--;
            line_data[l] = qd[l].pop_front();
            line_valid[l] = qv[l].pop_front();
          end
        end
      end
      for (int l = 0; l < NumLanes; l++) begin
        out_data[l] = line_data[reverse ? NumLanes - 1 - l : l];
        out_valid[l] = line_valid[reverse ? NumLanes - 1 - l : l];
      end
    endfunction

    //------------------------------------------------------------------------------------------
    // Key slot watch and tag attacker of the security tests
    //------------------------------------------------------------------------------------------

    bit slot_watch;
    bit new_slot;
    bit switch_armed;
    bit switch_to;
    bit switch_written;
    int switch_late;
    int switch_grace = 8;
    bit slot_of[longint];
    longint switches_seen;
    longint replays_across;
    int attack_left;
    int attack_gap;
    int attack_skip;
    longint attacked;
    int attack_seq[$];
    longint attack_cycle[$];

    // Expect new data flits to move to slot `to`. Once the CTRL write has completed
    // (switch_written), only flits already sealed under the old slot may follow, which are
    // counted against switch_grace rather than timed, because replays go ahead of new flits.
    function void expect_switch(bit to);
      switch_armed = 1'b1;
      switch_to = to;
      switch_written = 1'b0;
      switch_late = 0;
    endfunction

    // New data flits carry the selected slot, a resent flit keeps the slot it was first sent under
    function void watch_slot(lmg_header_t h, longint cyc);
      longint e;
      e = ext_sequence(int'(h.seq));
      if (e > ext_top) begin
        if (switch_armed && h.key_slot == switch_to) begin
          new_slot = switch_to;
          switch_armed = 1'b0;
          switches_seen++;
          lmg_tb_log::info($sformatf("%s: first new data flit under slot %0d", where(int'(h.seq), e), h.key_slot));
        end else if (h.key_slot != new_slot) begin
          lmg_tb_log::fail($sformatf("%s: new data flit under slot %0d, selected slot %0d", where(int'(h.seq), e),
                                     h.key_slot, new_slot));
        end else if (switch_armed && switch_written && ++switch_late > switch_grace) begin
          lmg_tb_log::fail($sformatf("%s: new data flit under slot %0d in cycle %0d, %0d after the CTRL write to slot %0d completed",
                                     where(int'(h.seq), e), h.key_slot, cyc, switch_late, switch_to));
        end
        slot_of[e] = h.key_slot;
        if (slot_of.exists(e - WindowFlits * 4)) slot_of.delete(e - WindowFlits * 4);
        return;
      end
      if (!slot_of.exists(e)) return;
      if (slot_of[e] != h.key_slot) begin
        lmg_tb_log::fail($sformatf("%s: resent under slot %0d, first sent under slot %0d", where(int'(h.seq), e),
                                   h.key_slot, slot_of[e]));
      end
      if (h.key_slot != new_slot) replays_across++;
    endfunction

    // Change ciphertext of a new data flit in its second half and rewrite CRC and parity to match
    function void attack_flit(logic [FlitBits-1:0] flit, longint c1, inout logic [NumLanes-1:0][LaneBits-1:0] d);
      lmg_header_t h;
      bit [FlitBits-1:0] forged;
      int slots[$];
      int slot;
      int byte_index;
      h = flit_header(flit);
      if (!h.data || cur_destroy || cur_flip || ext_sequence(int'(h.seq)) <= ext_top) return;
      if (attack_skip > 0) begin
        attack_skip--;
        return;
      end
      for (int s = SlotsPerHalf; s < TagSlot; s++) begin
        lmg_desc_t desc;
        desc = flit_desc(flit, s);
        if (desc.valid) slots.push_back(s);
      end
      if (slots.size() == 0) return;

      // Check the reference against the flit as sent before trusting it
      forged = flit;
      lmg_ref_flit_reseal(forged);
      if (forged !== flit) lmg_tb_log::fail($sformatf("%s: reference CRC or RS parity differs from the flit as sent", name));

      // Flip one byte of a data slot and reseal
      slot = slots[rng.range(0, slots.size() - 1)];
      byte_index = Slot0Offset + GranuleBytes * slot + rng.range(0, GranuleBytes - 1);
      forged[8*byte_index+:8] ^= 8'(rng.range(1, 255));
      lmg_ref_flit_reseal(forged);
      if (lmg_ref_flit_ok(forged) == 0 || lmg_ref_rs_ok(forged) == 0 || forged[HalfBits-1:0] !== flit[HalfBits-1:0]) begin
        lmg_tb_log::fail($sformatf("%s: forged flit of seq %0d is not CRC-good with clean codewords", name, h.seq));
      end
      d = forged[FlitBits-1:HalfBits];
      attacked++;
      attack_left--;
      attack_skip = attack_gap;
      attack_seq.push_back(int'(h.seq));
      attack_cycle.push_back(c1);
      lmg_tb_log::info($sformatf("%s: seq %0d forged in byte %0d of slot %0d, CRC and parity rewritten", name, h.seq,
                                 byte_index, slot));
    endfunction

    //------------------------------------------------------------------------------------------
    // Directed faults of the corner tests, decided on the header of each first half
    //------------------------------------------------------------------------------------------
    int newest_seq = -1;
    int kill_first[int];
    int kill_last[int];
    int copies_seen[int];
    bit pick_next;
    int pick_first;
    int pick_last;
    int pick_slot = -1;
    int picked_seq = -1;
    lmg_ack_e ack_kill_type;
    int ack_kill_left;
    longint ack_killed;

    // Destroy copies first to last (counted from now, last -1 for all) of data sequence seq
    function void kill_copies(int seq, int first, int last);
      kill_first[seq] = first;
      kill_last[seq] = last;
      copies_seen[seq] = 0;
    endfunction

    // The same for the next new data flit, whose sequence lands in picked_seq
    function void kill_next(int first, int last);
      pick_next = 1'b1;
      pick_first = first;
      pick_last = last;
      pick_slot = -1;
      picked_seq = -1;
    endfunction

    // The same for the next new data flit sealed under key slot `slot`
    function void kill_next_under(int slot, int first, int last);
      kill_next(first, last);
      pick_slot = slot;
    endfunction

    // Destroy the next count flits whose header carries an ACK or a NAK of this type
    function void kill_acks(lmg_ack_e kind, int count);
      ack_kill_type = kind;
      ack_kill_left = count;
    endfunction

    // Stop destroying copies of seq, keeping its copy count
    function void release_seq(int seq);
      if (kill_last.exists(seq)) kill_last[seq] = 0;
    endfunction

    function int copies(int seq);
      return copies_seen.exists(seq) ? copies_seen[seq] : 0;
    endfunction

    function bit directed_destroy(lmg_header_t h);
      bit kill;
      int seq;
      kill = 1'b0;
      seq = int'(h.seq);
      if (h.data) begin
        if (newest_seq < 0 || ((seq - newest_seq) & 1023) inside {[1 : 511]}) begin
          newest_seq = seq;
          if (pick_next && (pick_slot < 0 || int'(h.key_slot) == pick_slot)) begin
            pick_next = 1'b0;
            picked_seq = seq;
            kill_copies(seq, pick_first, pick_last);
          end
        end
        if (kill_first.exists(seq)) begin
          copies_seen[seq]++;
          kill = copies_seen[seq] >= kill_first[seq] && (kill_last[seq] < 0 || copies_seen[seq] <= kill_last[seq]);
        end
      end
      if (ack_kill_left > 0 && h.ack_type == ack_kill_type) begin
        ack_kill_left--;
        ack_killed++;
        kill = 1'b1;
      end
      return kill;
    endfunction

    //------------------------------------------------------------------------------------------
    // Link management controls
    //------------------------------------------------------------------------------------------

    // Send nothing at all, like a port without a peer
    bit silent;

    // Drop whole flits from the next flit boundary; a transmitter that leaves flit mode ends it
    int cut_flits;
    bit cutting;
    longint flits_cut;

    // Destroy pattern_count evenly spread flits in every pattern_period flits, so that every run
    // of pattern_period consecutive flits holds exactly pattern_count destroyed ones
    int unsigned pattern_period;
    int unsigned pattern_count;
    longint pattern_index;
    longint pattern_destroyed;

    function bit pattern_next();
      longint i;
      if (pattern_period == 0) return 1'b0;
      i = pattern_index % longint'(pattern_period);
      pattern_index++;
      if ((i + 1) * longint'(pattern_count) / longint'(pattern_period) >
          i * longint'(pattern_count) / longint'(pattern_period)) begin
        pattern_destroyed++;
        return 1'b1;
      end
      return 1'b0;
    endfunction

    // Called after the monitor, which has just set expect_second if this word is a first half
    function void link_cut(logic [NumLanes-1:0] in_valid, inout logic [NumLanes-1:0] v);
      if (silent) begin
        v = '0;
        return;
      end
      if (!locked) begin
        cutting = 1'b0;
        cut_flits = 0;
        return;
      end
      if (in_valid === '1 && expect_second) begin
        cutting = cut_flits > 0;
        if (cutting) begin
          cut_flits--;
          flits_cut++;
        end
      end
      if (cutting) v = '0;
    endfunction

    function bit cut_done();
      return cut_flits == 0 && !cutting;
    endfunction

    // Destroy every flit word from the first one on and pass training words untouched, so the
    // receiver trains but never gets a CRC-good flit. Flit-phase damage starts only at the
    // second flit of a link, which would let the first one through.
    bit block_flits;
    longint blocked_words;

    function bit training_word(logic [LaneBits-1:0] word);
      return word[63:0] == TrainingPattern && word[127:64] == TrainingPattern;
    endfunction

    function void block_flit_words(logic [NumLanes-1:0] v, inout logic [NumLanes-1:0][LaneBits-1:0] d);
      bit training;
      if (!block_flits || v === '0) return;
      training = 1'b0;
      for (int l = 0; l < NumLanes; l++) if (v[l] === 1'b1 && training_word(d[l])) training = 1'b1;
      if (training) return;
      for (int b = 0; b < 16; b++) d[1][8*b+:8] ^= 8'(rng.range(1, 255));
      blocked_words++;
    endfunction
  endclass

  // APB4 master, one per tile
  class lmg_apb_agent;
    virtual lmg_apb_if vif;
    int tile;
    int timeout_cycles;
    longint completed;
    bit trace;

    function new(virtual lmg_apb_if apb_vif, int tile_index);
      vif = apb_vif;
      tile = tile_index;
      timeout_cycles = 2000;
      trace = $test$plusargs("apb_trace");
    endfunction

    // Setup phase at the next edge, or at this one when no_wait is set
    task automatic access(bit is_write, logic [15:0] addr, logic [31:0] wdata, bit no_wait,
                          output logic [31:0] rdata, output bit slverr);
      lmg_apb_req_t r;
      int waited;
      if (!no_wait) @(posedge vif.pclk);
      r = '0;
      r.psel = 1'b1;
      r.pwrite = is_write;
      r.paddr = addr;
      r.pwdata = wdata;
      r.pstrb = is_write ? 4'hF : 4'h0;
      vif.req <= r;
      @(posedge vif.pclk);
      r.penable = 1'b1;
      vif.req <= r;
      waited = 0;
      forever begin
        @(posedge vif.pclk);
        if (trace) begin
          lmg_tb_log::info($sformatf("tile %0d APB psel %0d penable %0d pwrite %0d paddr %04h pready %0d pslverr %0d prdata %08h",
                                     tile, vif.req.psel, vif.req.penable, vif.req.pwrite, vif.req.paddr,
                                     vif.rsp.pready, vif.rsp.pslverr, vif.rsp.prdata));
        end
        if (vif.rsp.pready === 1'b1) break;
        waited++;
        if (waited > timeout_cycles) begin
          lmg_tb_log::fail($sformatf("tile %s APB %s 0x%04h: no PREADY in %0d PCLK cycles",
                                     tile == 0 ? "A" : "B", is_write ? "write" : "read", addr, timeout_cycles));
        end
      end
      rdata = vif.rsp.prdata;
      slverr = vif.rsp.pslverr === 1'b1;
      vif.req <= '0;
      completed++;
    endtask

    task automatic write(logic [15:0] addr, logic [31:0] data);
      logic [31:0] rdata;
      bit slverr;
      access(1'b1, addr, data, 1'b0, rdata, slverr);
      if (slverr) lmg_tb_log::fail($sformatf("tile %s APB write 0x%04h: PSLVERR", tile == 0 ? "A" : "B", addr));
    endtask

    task automatic read(logic [15:0] addr, output logic [31:0] data);
      bit slverr;
      access(1'b0, addr, '0, 1'b0, data, slverr);
      if (slverr) lmg_tb_log::fail($sformatf("tile %s APB read 0x%04h: PSLVERR", tile == 0 ? "A" : "B", addr));
    endtask

    task automatic expect_error(bit is_write, logic [15:0] addr);
      logic [31:0] rdata;
      bit slverr;
      access(is_write, addr, '0, 1'b0, rdata, slverr);
      if (!slverr) begin
        lmg_tb_log::fail($sformatf("tile %s APB %s 0x%04h: PSLVERR expected", tile == 0 ? "A" : "B",
                                   is_write ? "write" : "read", addr));
      end
    endtask
  endclass

endpackage
