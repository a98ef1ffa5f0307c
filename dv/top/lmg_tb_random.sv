// Lamongan-LL constrained-random test configuration

`timescale 1ps / 1ps

package lmg_tb_random;
  import lmg_pkg::*;
  import lmg_tb_pkg::*;

  // Seed of the drawing process for a part drawn with part_seed
  function automatic int unsigned process_seed(int unsigned part_seed);
    return part_seed ^ 32'h9E37_79B9;
  endfunction

  // Message length classes of one source
  typedef enum bit [1:0] {
    SizeShort,
    SizeMedium,
    SizeLong,
    SizeAny
  } lmg_size_mix_e;

  // Source, sink and arbitration weights of one port of one tile
  class lmg_traffic_cfg;
    int tile;
    int port;
    bit engine_peer;
    int unsigned messages_max;

    rand bit [6:0] messages;
    rand bit [NumVcs-1:0] vc_mask;
    rand lmg_size_mix_e size_mix;
    rand bit [5:0] len_min;
    rand bit [5:0] len_max;
    rand bit [2:0] depth;
    rand bit [6:0] valid_pct;
    rand bit [5:0] gap_cycles;
    rand bit [3:0] tkeep_partial_pct;
    rand bit [3:0] overlength_pct;
    rand bit [3:0] cut_pct;
    rand bit [6:0] ready_pct;
    rand bit [15:0] vc_toggle_ppm;
    rand bit [NumVcs*4-1:0] vc_weight;

    constraint c_messages {
      messages inside {[messages_max / 2 : messages_max]};
    }

    // VC 2 toward an engine-mode port is for contributions only, so data stays off it
    constraint c_vcs {
      vc_mask != '0;
      engine_peer -> vc_mask[VcReduction] == 1'b0;
    }

    constraint c_lengths {
      size_mix dist {SizeShort := 2, SizeMedium := 2, SizeLong := 2, SizeAny := 3};
      len_min inside {[1 : MaxMsgGranules]};
      len_max inside {[1 : MaxMsgGranules]};
      len_min <= len_max;
      size_mix == SizeShort -> len_min <= 2 && len_max <= 8;
      size_mix == SizeMedium -> len_min <= 9 && len_max inside {[8 : 16]};
      size_mix == SizeLong -> len_min >= 17 && len_max == MaxMsgGranules;
      size_mix == SizeAny -> len_min == 1 && len_max == MaxMsgGranules;
    }

    constraint c_source {
      depth inside {[1 : 4]};
      valid_pct dist {100 := 2, [40 : 99] :/ 2};
      gap_cycles dist {0 := 4, [1 : 60] :/ 1};
      tkeep_partial_pct dist {0 := 3, [1 : 10] :/ 1};
      overlength_pct dist {0 := 3, [1 : 5] :/ 1};
      cut_pct dist {0 := 3, [1 : 5] :/ 1};
    }

    constraint c_sink {
      ready_pct dist {100 := 2, [30 : 99] :/ 2};
      vc_toggle_ppm dist {0 := 2, [1000 : 50000] :/ 2};
    }

    function new(int tile_index, int port_index);
      tile = tile_index;
      port = port_index;
      messages_max = 40;
      messages = 0;
      vc_mask = '1;
      size_mix = SizeAny;
      len_min = 1;
      len_max = MaxMsgGranules;
      depth = 2;
      valid_pct = 100;
      gap_cycles = 0;
      tkeep_partial_pct = 0;
      overlength_pct = 0;
      cut_pct = 0;
      ready_pct = 100;
      vc_toggle_ppm = 0;
      vc_weight = 16'h1111;
    endfunction

    // Knobs of the source and sink; traffic starts with start()
    function void apply(lmg_axis_source src, lmg_axis_sink snk);
      src.gen_depth = int'(depth);
      src.valid_pct = int'(valid_pct);
      src.gap_cycles = int'(gap_cycles);
      src.tkeep_partial_pct = int'(tkeep_partial_pct);
      src.overlength_pct = int'(overlength_pct);
      src.cut_pct = int'(cut_pct);
      snk.ready_pct = int'(ready_pct);
      snk.vc_toggle_ppm = int'(vc_toggle_ppm);
    endfunction

    function void start(lmg_axis_source src);
      src.gen_vc_mask = vc_mask;
      src.gen_len_min = int'(len_min);
      src.gen_len_max = int'(len_max);
      src.gen_remaining = int'(messages);
    endfunction

    function string describe();
      return $sformatf(
          "%0d msgs vcs %b len %0d..%0d (%s) depth %0d valid %0d%% gap %0d partial %0d%% overlength %0d%% cut %0d%% | sink ready %0d%% vc toggle %0d ppm | VC_WEIGHT %04h",
          messages, vc_mask, len_min, len_max, size_mix.name(), depth, valid_pct, gap_cycles,
          tkeep_partial_pct, overlength_pct, cut_pct, ready_pct, vc_toggle_ppm, vc_weight);
    endfunction
  endclass

  // Line and fault profile of one direction of one port
  class lmg_fault_cfg;
    int tile;
    int port;
    bit faulty;
    bit heavy;

    rand bit [5:0] delay;
    rand bit [3:0] skew0;
    rand bit [3:0] skew1;
    rand bit [3:0] skew2;
    rand bit [3:0] skew3;
    rand bit reverse;
    rand bit use_loss;
    rand bit use_flip;
    rand bit use_bit_flip;
    rand bit use_burst;
    rand bit use_drop;
    rand bit use_bubble;
    rand bit [16:0] flit_error_ppm;
    rand bit [16:0] flit_flip_ppm;
    rand bit [16:0] bit_flip_ppm;
    rand bit [16:0] burst_ppm;
    rand bit [3:0] burst_bytes;
    rand bit [16:0] drop_ppm;
    rand bit [16:0] bubble_ppm;
    rand bit lock_loss;

    // Credits cover a channel delay of at most 40 cycles, and the tile deskews at most 8
    constraint c_line {
      delay dist {16 := 2, [1 : 40] :/ 2};
      skew0 inside {[0 : 8]};
      skew1 inside {[0 : 8]};
      skew2 inside {[0 : 8]};
      skew3 inside {[0 : 8]};
    }

    // Rates hang on enable bits, not dist, because a dist bucket is drawn before the solve and
    // would conflict with the clean and heavy rules
    constraint c_kinds {
      !faulty -> !use_loss && !use_flip && !use_bit_flip && !use_burst && !use_bubble;
      !heavy -> !use_drop && !lock_loss;
      faulty -> use_loss || use_flip || use_bit_flip || use_burst;
    }

    // A lane whose dropped word meets a pending bubble catches up by one cycle and can leave
    // the 8-cycle deskew range for good, so drops and bubbles never share a channel
    constraint c_drop_bubble {
      use_drop -> !use_bubble;
    }

    constraint c_rates {
      use_loss -> flit_error_ppm inside {[1000 : 12000]};
      !use_loss -> flit_error_ppm == 0;
      use_flip -> flit_flip_ppm inside {[10000 : 100000]};
      !use_flip -> flit_flip_ppm == 0;
      use_bit_flip -> bit_flip_ppm inside {[100 : 2000]};
      !use_bit_flip -> bit_flip_ppm == 0;
      use_burst -> burst_ppm inside {[200 : 1000]};
      !use_burst -> burst_ppm == 0;
      burst_bytes inside {[1 : 8]};
      use_drop -> drop_ppm inside {[40 : 80]};
      !use_drop -> drop_ppm == 0;
      use_bubble -> bubble_ppm inside {[500 : 5000]};
      !use_bubble -> bubble_ppm == 0;
    }

    // A burst of five bytes or more hits one codeword twice and loses the flit. Keep the lost
    // flits under about 1.2%, below the default error-rate retrain threshold of 64 in 4,096.
    constraint c_budget {
      burst_bytes > 4 -> 18'(flit_error_ppm) + 18'(burst_ppm) * 8 <= 12000;
    }

    function new(int tile_index, int port_index);
      tile = tile_index;
      port = port_index;
      delay = 16;
      burst_bytes = 4;
    endfunction

    // Line set-up, only while the link is held down
    function void configure(lmg_channel chan);
      int skew[NumLanes];
      skew[0] = int'(skew0);
      skew[1] = int'(skew1);
      skew[2] = int'(skew2);
      skew[3] = int'(skew3);
      chan.configure(int'(delay), skew, reverse);
      chan.clear_faults();
    endfunction

    function void apply_faults(lmg_channel chan);
      chan.flit_error_ppm = flit_error_ppm;
      chan.flit_flip_ppm = flit_flip_ppm;
      chan.bit_flip_ppm = bit_flip_ppm;
      chan.burst_ppm = burst_ppm;
      chan.burst_bytes = int'(burst_bytes);
      chan.drop_ppm = drop_ppm;
      chan.bubble_ppm = bubble_ppm;
    endfunction

    function string describe();
      string s;
      s = $sformatf("delay %0d skew %0d %0d %0d %0d", delay, skew0, skew1, skew2, skew3);
      if (reverse) s = {s, " reversed"};
      if (!faulty) return {s, ", no faults"};
      s = {s, $sformatf(", flit loss %0d ppm, flit flip %0d ppm, bit flip %0d ppm, burst %0d ppm x %0d bytes",
                        flit_error_ppm, flit_flip_ppm, bit_flip_ppm, burst_ppm, burst_bytes)};
      s = {s, $sformatf(", drop %0d ppm, bubble %0d ppm", drop_ppm, bubble_ppm)};
      if (lock_loss) s = {s, ", forced lock loss"};
      return s;
    endfunction
  endclass

  // One collective context: ports and slot counts by rank
  class lmg_red_ctx_rand;
    int unsigned slots_max;

    rand bit [1:0] fmt;
    rand bit [1:0] op;
    rand bit [2:0] ranks;
    rand bit [1:0] port0;
    rand bit [1:0] port1;
    rand bit [1:0] port2;
    rand bit [1:0] port3;
    rand bit [4:0] slots0;
    rand bit [4:0] slots1;
    rand bit [4:0] slots2;
    rand bit [4:0] slots3;
    rand bit [4:0] chunks;

    constraint c_kind {
      fmt inside {FmtFp32, FmtBf16, FmtInt32};
      op inside {OpSum, OpMin, OpMax};
      ranks inside {[2 : MaxRanks]};
    }

    // Rank ports are a permutation, and only the first ranks of it are used
    constraint c_ports {
      port0 != port1;
      port0 != port2;
      port0 != port3;
      port1 != port2;
      port1 != port3;
      port2 != port3;
    }

    constraint c_slots {
      slots0 inside {[1 : slots_max]};
      slots1 inside {[1 : slots_max]};
      slots2 inside {[1 : slots_max]};
      slots3 inside {[1 : slots_max]};
      chunks inside {[1 : 16]};
    }

    function new();
      slots_max = 1;
    endfunction

    function lmg_red_ctx_cfg build(int id);
      lmg_red_ctx_cfg cfg;
      int port_of[MaxRanks];
      int slots_of[MaxRanks];
      port_of = '{int'(port0), int'(port1), int'(port2), int'(port3)};
      slots_of = '{int'(slots0), int'(slots1), int'(slots2), int'(slots3)};
      cfg = new();
      cfg.id = id;
      cfg.fmt = lmg_fmt_e'(fmt);
      cfg.op = lmg_op_e'(op);
      cfg.ranks = int'(ranks);
      cfg.chunks = int'(chunks);
      for (int r = 0; r < MaxRanks; r++) cfg.rank_port[r] = r < cfg.ranks ? port_of[r] : 0;
      for (int p = 0; p < NumPorts; p++) begin
        cfg.slot_count[p] = 0;
        cfg.slot_base[p] = 0;
      end
      for (int r = 0; r < cfg.ranks; r++) cfg.slot_count[port_of[r]] = slots_of[r];
      return cfg;
    endfunction
  endclass

  // Collective set-up: contexts, ids, staging slots and engine events
  class lmg_red_setup_cfg;
    rand bit [4:0] contexts;
    rand bit [7:0] first_id;
    rand bit [4:0] id_stride;
    rand bit [4:0] slots_max;
    rand bit [11:0] rank0_delay;
    rand bit [2:0] accel_depth;
    rand bit [1:0] residue_injections;
    lmg_red_ctx_rand ctx[$];

    constraint c_contexts {
      contexts inside {[1 : 16]};
      id_stride inside {[1 : 16]};
      12'(first_id) + 12'(contexts - 1) * 12'(id_stride) < MaxContexts;
    }

    // Sixteen contexts of at most sixteen slots never oversubscribe the 256 slots of a port
    constraint c_slots {
      slots_max inside {[1 : 16]};
      10'(contexts) * 10'(slots_max) <= StagingSlotsMax;
    }

    constraint c_events {
      rank0_delay dist {0 := 2, [100 : 1500] :/ 1};
      accel_depth inside {[1 : 4]};
      residue_injections dist {0 := 2, [1 : 2] :/ 1};
    }

    function new();
      contexts = 0;
    endfunction

    // Draw every context, each with its own randomize call
    function void draw_contexts(int unsigned seed, bit seed_process);
      ctx.delete();
      for (int i = 0; i < int'(contexts); i++) begin
        lmg_red_ctx_rand c;
        c = new();
        c.slots_max = slots_max;
        c.srandom(seed + 7919 * i);
        if (seed_process) process::self().srandom(process_seed(seed + 7919 * i));
        if (c.randomize() == 0) lmg_tb_log::fail($sformatf("random configuration: context %0d did not randomize", i));
        ctx.push_back(c);
      end
    endfunction

    // Contexts with disjoint slot ranges, packed from slot 0 on every port
    function void build(ref lmg_red_ctx_cfg list[$]);
      int next_base[NumPorts];
      foreach (next_base[p]) next_base[p] = 0;
      list.delete();
      foreach (ctx[i]) begin
        lmg_red_ctx_cfg cfg;
        cfg = ctx[i].build(int'(first_id + i * id_stride));
        for (int p = 0; p < NumPorts; p++) begin
          cfg.slot_base[p] = next_base[p];
          next_base[p] += cfg.slot_count[p];
          if (next_base[p] > StagingSlotsMax) lmg_tb_log::fail("random configuration: staging slots oversubscribed");
        end
        list.push_back(cfg);
      end
    endfunction

    function string describe_context(int i);
      lmg_red_ctx_rand c;
      c = ctx[i];
      return $sformatf("context %0d: %s %s, %0d ranks on ports %0d %0d %0d %0d, slots %0d %0d %0d %0d, %0d chunks",
                       first_id + i * id_stride, lmg_fmt_e'(c.fmt), lmg_op_e'(c.op), c.ranks,
                       c.port0, c.port1, c.port2, c.port3, c.slots0, c.slots1, c.slots2, c.slots3,
                       c.chunks);
    endfunction
  endclass

  // Whole configuration of one random run
  class lmg_random_cfg;
    bit engine;

    rand bit reduction;
    rand bit [6:0] messages_max;
    rand bit [NumTiles*NumPorts-1:0] fault_mask;
    rand bit [NumTiles*NumPorts-1:0] heavy_mask;
    rand bit [11:0] event_cycles;
    rand bit stall_tile;
    rand bit [1:0] stall_port;
    rand bit stall;
    rand bit [1:0] stall_vc;
    rand bit [11:0] stall_cycles;
    rand bit retrain;
    rand bit retrain_tile;
    rand bit [1:0] retrain_port;

    lmg_traffic_cfg traffic[NumTiles][NumPorts];
    lmg_fault_cfg fault[NumTiles][NumPorts];
    lmg_red_setup_cfg red;
    string draw_state;

    // Channel t * NumPorts + p carries tile t's transmit side of port p
    constraint c_top {
      reduction == engine;
      messages_max inside {[20 : 80]};
      fault_mask != '0;
      (heavy_mask & ~fault_mask) == '0;
      $countones(heavy_mask) <= 2;
      event_cycles inside {[100 : 1500]};
    }

    constraint c_events {
      stall dist {1'b0 := 1, 1'b1 := 2};
      stall_cycles inside {[200 : 2000]};
      retrain dist {1'b0 := 2, 1'b1 := 1};
    }

    function new();
      for (int t = 0; t < NumTiles; t++) begin
        for (int p = 0; p < NumPorts; p++) begin
          traffic[t][p] = new(t, p);
          fault[t][p] = new(t, p);
        end
      end
      red = new();
      stall = 1'b0;
      retrain = 1'b0;
    endfunction

    // Seed the drawing process along with each part. Verilator takes the bucket of every dist
    // constraint from the process RNG, not the object's, and that RNG starts from
    // +verilator+seed. A given draw_state replays one unseeded process RNG from that state
    // instead, which is how the draws made before this seeding are repeated.
    function void seed_process(int unsigned part_seed);
      if (draw_state == "") process::self().srandom(process_seed(part_seed));
    endfunction

    // The top object first, then each part with its own seed, so that a part never shifts
    // the draw of another
    function void draw(int unsigned seed, bit engine_built);
      process proc;
      proc = process::self();
      engine = engine_built;
      lmg_tb_log::info($sformatf("random configuration: process RNG state %s on entry", proc.get_randstate()));
      if (draw_state != "") begin
        lmg_tb_log::info($sformatf("random configuration: replaying from process RNG state %s", draw_state));
        proc.set_randstate(draw_state);
      end

      srandom(seed);
      seed_process(seed);
      if (randomize() == 0) lmg_tb_log::fail("random configuration: top level did not randomize");
      for (int t = 0; t < NumTiles; t++) begin
        for (int p = 0; p < NumPorts; p++) begin
          lmg_traffic_cfg tc;
          lmg_fault_cfg fc;
          tc = traffic[t][p];
          tc.engine_peer = reduction && t == 0;
          tc.messages_max = messages_max;
          tc.srandom(seed * 101 + 10 * t + p);
          seed_process(seed * 101 + 10 * t + p);
          if (tc.randomize() == 0) lmg_tb_log::fail($sformatf("random configuration: traffic %0d.%0d did not randomize", t, p));
          fc = fault[t][p];
          fc.faulty = fault_mask[t*NumPorts+p];
          fc.heavy = heavy_mask[t*NumPorts+p];
          fc.srandom(seed * 211 + 10 * t + p);
          seed_process(seed * 211 + 10 * t + p);
          if (fc.randomize() == 0) lmg_tb_log::fail($sformatf("random configuration: faults %0d.%0d did not randomize", t, p));
        end
      end
      if (reduction) begin
        red.srandom(seed * 307);
        seed_process(seed * 307);
        if (red.randomize() == 0) lmg_tb_log::fail("random configuration: collective set-up did not randomize");
        red.draw_contexts(seed * 401, draw_state == "");
      end
    endfunction

    function void print(string prefix);
      string tile_name[NumTiles];
      tile_name = '{"A", "B"};
      lmg_tb_log::info($sformatf("%s: up to %0d messages per source, faults on channels %b (heavy %b), events after %0d cycles",
                                 prefix, messages_max, fault_mask, heavy_mask, event_cycles));
      if (stall) begin
        lmg_tb_log::info($sformatf("%s: m_vc_ready[%0d] held low at tile %s port %0d for %0d cycles", prefix,
                                   stall_vc, tile_name[stall_tile], stall_port, stall_cycles));
      end
      if (retrain) begin
        lmg_tb_log::info($sformatf("%s: software retrain of tile %s port %0d", prefix, tile_name[retrain_tile], retrain_port));
      end
      for (int t = 0; t < NumTiles; t++) begin
        for (int p = 0; p < NumPorts; p++) begin
          lmg_tb_log::info($sformatf("%s: %s port %0d: %s", prefix, tile_name[t], p, traffic[t][p].describe()));
        end
      end
      for (int t = 0; t < NumTiles; t++) begin
        for (int p = 0; p < NumPorts; p++) begin
          lmg_tb_log::info($sformatf("%s: channel %s->%s port %0d: %s", prefix, tile_name[t], tile_name[1-t], p,
                                     fault[t][p].describe()));
        end
      end
      if (reduction) begin
        lmg_tb_log::info($sformatf("%s: %0d contexts, ids from %0d step %0d, at most %0d slots, rank 0 delay %0d, accelerator depth %0d, %0d residue injections",
                                   prefix, red.contexts, red.first_id, red.id_stride, red.slots_max,
                                   red.rank0_delay, red.accel_depth, red.residue_injections));
        foreach (red.ctx[i]) lmg_tb_log::info($sformatf("%s: %s", prefix, red.describe_context(i)));
      end
    endfunction
  endclass

endpackage
