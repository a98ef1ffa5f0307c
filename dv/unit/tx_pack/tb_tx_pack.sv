// Transmit packer testbench

module tb_tx_pack;
  import lmg_pkg::*;

  parameter bit Sec = 1'b0;

  localparam int DataSlots = Sec ? NumSlots - 1 : NumSlots;
  localparam int NumSources = NumVcs + 1;
  localparam int ResultSource = NumVcs;
  localparam int MsgLimit = 32;
  localparam int SeqSpace = 1 << SeqBits;
  localparam int CreditSpace = 1 << CreditBits;
  localparam longint MaxCycles = 600000;
  localparam int LatencyBudget = 4;
  localparam int StallLimit = 5000;

  // Stream states of the reference model
  localparam int InIdle = 0;
  localparam int InOpen = 1;
  localparam int InFull = 2;
  localparam int InExcess = 3;

  // Item kinds
  localparam int ItemNormal = 0;
  localparam int ItemBadKeep = 1;
  localparam int ItemOverlong = 2;
  localparam int ItemCut = 3;
  localparam int ItemStray = 4;

  typedef logic [GranuleBits-1:0] granule_t;

  class Message;
    granule_t data        [$];
    bit       cut;
    int       vc;
    int       source;
    longint   start_cycle;
    int       first_slot;
    int       granule_seq [$];
  endclass

  // Design under test
  logic                         clk;
  logic                         rst_n;
  lmg_axis_req_t                s_axis_req;
  lmg_axis_rsp_t                s_axis_rsp;
  logic           [ NumVcs-1:0] s_vc_ready;
  logic                         result_valid;
  lmg_red_msg_t                 result;
  logic                         result_ready;
  lmg_port_ctrl_t               ctrl;
  lmg_link_ctl_t                link;
  lmg_rx_ctl_t                  rx_ctl;
  logic           [SeqBits-1:0] ack_point;
  lmg_tx_flit_t                 flit;
  logic                         flit_ready;
  logic                         tkeep_error;
  logic                         overlength;
  logic                         lost_message;
  logic                         framing_error;

  lmg_tx_pack #(
    .Sec(Sec)
  ) dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_req   (s_axis_req),
    .s_axis_rsp   (s_axis_rsp),
    .s_vc_ready   (s_vc_ready),
    .result_valid (result_valid),
    .result       (result),
    .result_ready (result_ready),
    .ctrl         (ctrl),
    .link         (link),
    .rx_ctl       (rx_ctl),
    .ack_point    (ack_point),
    .flit         (flit),
    .flit_ready   (flit_ready),
    .tkeep_error  (tkeep_error),
    .overlength   (overlength),
    .lost_message (lost_message),
    .framing_error(framing_error)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Knobs set by the test sequence
  bit     drive_on = 0;
  int     vc_mask = 4'hF;
  int     gap_pct = 0;
  int     len_mode = 0;
  bit     mixed_items = 0;
  int     ready_mode = 2;
  int     ready_pct = 50;
  int     ack_pct = 100;
  int     hold_per_10k = 0;
  int     free_rate = 64;
  int     advert_pct = 100;
  int     result_pct = 0;
  int     drop_per_10k = 0;
  bit     reinit_request = 0;
  bit     engine_request = 0;
  int     buffer_next            [    NumVcs];
  int     stats_phase = 0;

  // Reference model state
  longint cycle = 0;
  longint last_progress = 0;
  Message expected               [NumSources] [$];
  int     popped                 [NumSources];
  int     boundary               [NumSources];
  int     in_state = InIdle;
  int     in_vc = 0;
  int     in_beats = 0;
  bit     in_promised = 0;
  Message in_msg;
  bit     beat_taken = 0;
  bit     keep_due = 0;
  bit     over_due = 0;
  bit     framing_due = 0;
  int     keep_count = 0;
  int     over_count = 0;
  int     framing_count = 0;
  int     cut_count = 0;
  int     limit_cut_count = 0;
  int     tail_dropped = 0;
  int     lost_seen = 0;
  int     lost_skipped = 0;

  // Receive side of the model
  bit     rx_open = 0;
  Message rx_msg;
  int     rx_last_seq = 0;
  int     mark_same = 0;
  int     mark_next = 0;
  int     whole_limit_seen = 0;
  int     cut_limit_seen = 0;
  int     crossing_seen = 0;
  longint rx_offer = 0;
  int     expected_seq = 0;
  bit     offer_seen = 0;
  int     offer_seq = 0;
  longint offer_cycle = 0;
  longint received               [    NumVcs];
  longint freed                  [    NumVcs];
  longint given                  [    NumVcs];
  int     buffer_size            [    NumVcs];
  int     advert_vc = 0;
  int     hold_left = 0;
  int     down_left = 0;
  bit     ready_toggle = 0;

  // Statistics
  longint granules_sent = 0;
  longint flits_sent = 0;
  longint partial_flits = 0;
  longint delivered = 0;
  longint results_delivered = 0;
  longint window_full_cycles = 0;
  longint credit_wait_cycles = 0;
  longint lat_min                [         3];
  longint lat_max                [         3];
  longint lat_sum                [         3];
  longint lat_count              [         3];
  longint result_lat_max = 0;
  int     order_log              [         $];

  function automatic int pending_messages();
    int total;
    total = 0;
    for (int s = 0; s < NumSources; s++) begin
      total += expected[s].size();
    end
    return total;
  endfunction

  task automatic dump_state();
    $display("  stream state %0d vc %0d, s_vc_ready %b, tvalid %0d tready %0d tuser %h", in_state,
             in_vc, s_vc_ready, s_axis_req.tvalid, s_axis_rsp.tready, s_axis_req.tuser);
    for (int s = 0; s < NumSources; s++) begin
      $display("  source %0d: %0d expected, head valid %0d", s, expected[s].size(),
               dut.head_valid[s]);
    end
    for (int v = 0; v < NumVcs; v++) begin
      $display("  VC %0d: received %0d freed %0d given %0d buffer %0d, start_ok %0d", v,
               received[v], freed[v], given[v], buffer_size[v], dut.start_ok[v]);
    end
    $display("  arbiter busy %0d discard %0d current %0d, beat valid %0d, flit valid %0d",
             dut.u_arbiter.busy_q, dut.u_arbiter.discard_q, dut.u_arbiter.current_q,
             dut.beat_valid, flit.valid);
    $display("  data_enable %0d, expected seq %0d, ack point %0d, ready mode %0d",
             link.data_enable, expected_seq, ack_point, ready_mode);
  endtask

  task automatic fail(input string reason);
    $display("[%0d] ERROR: %s", cycle, reason);
    dump_state();
    $fatal(1, "tb_tx_pack failed: %s", reason);
  endtask

  function automatic granule_t random_granule();
    granule_t value;
    for (int w = 0; w < GranuleBits / 32; w++) begin
      value[w*32+:32] = $urandom;
    end
    return value;
  endfunction

  // Reference rules for TKEEP: count granules up to the highest kept byte
  function automatic int keep_granules(input logic [BeatBytes-1:0] keep, input bit last,
                                       output bit bad);
    int highest;
    int granules;
    if (!last) begin
      bad = (keep != '1);
      return BeatGranules;
    end
    highest = -1;
    for (int b = 0; b < BeatBytes; b++) begin
      if (keep[b]) begin
        highest = b;
      end
    end
    granules = (highest < 0) ? 1 : highest / GranuleBytes + 1;
    bad = (highest < 0);
    for (int b = 0; b < granules * GranuleBytes; b++) begin
      if (!keep[b]) begin
        bad = 1;
      end
    end
    return granules;
  endfunction

  // Apply the stream rules to one accepted beat
  task automatic ingest_beat();
    bit start;
    int vc;
    int granules;
    bit bad;
    start = s_axis_req.tuser[TuserStart];
    vc = int'(s_axis_req.tuser[1:0]);
    granules = keep_granules(s_axis_req.tkeep, s_axis_req.tlast, bad);
    if (start) begin
      in_msg = new;
      in_msg.vc = vc;
      in_msg.source = vc;
      in_msg.start_cycle = cycle;
      for (int g = 0; g < granules; g++) begin
        in_msg.data.push_back(s_axis_req.tdata[g*GranuleBits+:GranuleBits]);
      end
      expected[vc].push_back(in_msg);
      keep_due = bad;
      in_vc = vc;
      in_beats = 1;
      in_promised = s_vc_ready[vc];
      in_state = s_axis_req.tlast ? InIdle : InOpen;
    end else begin
      case (in_state)
        InOpen: begin
          for (int g = 0; g < granules; g++) begin
            in_msg.data.push_back(s_axis_req.tdata[g*GranuleBits+:GranuleBits]);
          end
          keep_due = bad;
          in_beats++;
          if (s_axis_req.tlast) begin
            in_state = InIdle;
          end else if (in_msg.data.size() >= MsgLimit) begin
            // The 32nd granule without TLAST cuts the message at once
            in_msg.cut = 1;
            cut_count++;
            limit_cut_count++;
            in_state = InFull;
          end
        end
        InFull: begin
          over_due = 1;
          tail_dropped++;
          in_state = s_axis_req.tlast ? InIdle : InExcess;
        end
        InExcess: begin
          tail_dropped++;
          if (s_axis_req.tlast) begin
            in_state = InIdle;
          end
        end
        default: begin
          framing_due = 1;
        end
      endcase
    end
  endtask

  function automatic bit same_data(input Message a, input Message b);
    if (a.data.size() != b.data.size()) begin
      return 0;
    end
    foreach (a.data[i]) begin
      if (a.data[i] !== b.data[i]) begin
        return 0;
      end
    end
    return 1;
  endfunction

  // Messages before the last re-initialization boundary may be skipped
  function automatic int find_match(input int source, input Message msg);
    foreach (expected[source][i]) begin
      if (same_data(expected[source][i], msg)) begin
        return i;
      end
      if (popped[source] + i >= boundary[source]) begin
        return -1;
      end
    end
    return -1;
  endfunction

  task automatic finish_message(input Message msg, input bit cut);
    int sources[$];
    int found;
    Message want;
    longint latency;
    sources.push_back(msg.vc);
    if (msg.vc == int'(VcReduction)) begin
      sources.push_back(ResultSource);
    end
    foreach (sources[n]) begin
      found = find_match(sources[n], msg);
      if (found >= 0) begin
        for (int k = 0; k < found; k++) begin
          void'(expected[sources[n]].pop_front());
          popped[sources[n]]++;
          lost_skipped++;
        end
        want = expected[sources[n]].pop_front();
        popped[sources[n]]++;
        if (want.cut != cut) begin
          fail($sformatf(
               "VC %0d message of %0d granules: cut %0d, expected %0d",
               msg.vc,
               msg.data.size(),
               cut,
               want.cut
               ));
        end
        latency = rx_offer - want.start_cycle;
        order_log.push_back(sources[n]);
        if (sources[n] == ResultSource) begin
          results_delivered++;
          if (latency > result_lat_max) begin
            result_lat_max = latency;
          end
        end else begin
          delivered++;
          if (latency < lat_min[stats_phase]) begin
            lat_min[stats_phase] = latency;
          end
          if (latency > lat_max[stats_phase]) begin
            lat_max[stats_phase] = latency;
          end
          lat_sum[stats_phase] += latency;
          lat_count[stats_phase]++;
        end
        return;
      end
    end
    fail($sformatf(
         "VC %0d message of %0d granules matches no expected message", msg.vc, msg.data.size()));
  endtask

  // Check one flit handed over and de-pack it by descriptors
  task automatic take_flit();
    int count;
    lmg_desc_t desc;
    bit gated;
    if (int'(flit.seq) != expected_seq) begin
      fail($sformatf("flit sequence %0d, expected %0d", flit.seq, expected_seq));
    end
    if (((int'(flit.seq) - int'(ack_point)) & (SeqSpace - 1)) >= WindowFlits) begin
      fail($sformatf("flit %0d sent with ACK point %0d", flit.seq, ack_point));
    end
    expected_seq = (expected_seq + 1) & (SeqSpace - 1);
    if (flit.body.key_slot !== 1'b0) begin
      fail("key slot set");
    end
    if (Sec && (flit.body.desc[NumSlots-1] != '0 || flit.body.slots[NumSlots-1] != '0)) begin
      fail("tag slot used in the security build");
    end
    count = 0;
    for (int k = 0; k < NumSlots; k++) begin
      desc = flit.body.desc[k];
      if (!desc.valid) begin
        continue;
      end
      count++;
      gated = !(desc.vc == VcReduction && link.peer_engine_mode);
      if (gated) begin
        if (desc.som && received[desc.vc] + MsgLimit > given[desc.vc]) begin
          fail($sformatf(
               "VC %0d message started with %0d granules of credit",
               desc.vc,
               given[desc.vc] - received[desc.vc]
               ));
        end
        received[desc.vc]++;
        if (received[desc.vc] > given[desc.vc]) begin
          fail($sformatf("VC %0d credit overrun", desc.vc));
        end
      end
      if (desc.som) begin
        if (rx_open) begin
          fail($sformatf("VC %0d message cut without a mark", rx_msg.vc));
          finish_message(rx_msg, 1);
        end
        rx_msg = new;
        rx_msg.vc = int'(desc.vc);
        rx_msg.first_slot = k;
        rx_offer = offer_cycle;
        rx_open = 1;
      end else if (!rx_open) begin
        fail($sformatf("slot %0d continues no message", k));
      end else if (int'(desc.vc) != rx_msg.vc) begin
        fail($sformatf("slot %0d changes VC inside a message", k));
      end
      rx_msg.data.push_back(flit.body.slots[k]);
      rx_msg.granule_seq.push_back(int'(flit.seq));
      rx_last_seq = int'(flit.seq);
      if (rx_msg.data.size() > MsgLimit) begin
        fail($sformatf("VC %0d message longer than %0d granules", rx_msg.vc, MsgLimit));
      end
      if (desc.eom) begin
        whole_limit_seen += int'(rx_msg.data.size() == MsgLimit);
        finish_message(rx_msg, 0);
        rx_open = 0;
      end
    end

    // A cut mark ends the open message after the last slot, in its last flit or the next
    if (flit.body.cut.valid) begin
      if (!rx_open) begin
        fail("cut mark with no open message");
      end else if (int'(flit.body.cut.vc) != rx_msg.vc) begin
        fail($sformatf("cut mark on VC %0d, open message on VC %0d", flit.body.cut.vc, rx_msg.vc));
      end else begin
        case ((int'(flit.seq) - rx_last_seq) & (SeqSpace - 1))
          0: mark_same++;
          1: mark_next++;
          default: fail($sformatf("cut mark %0d flits after the last granule",
                                  (int'(flit.seq) - rx_last_seq) & (SeqSpace - 1)));
        endcase

        // Note a cut at 32 granules whose last beat spans two flits after a second-half start
        if (rx_msg.data.size() == MsgLimit) begin
          cut_limit_seen++;
          if (rx_msg.first_slot >= SlotsPerHalf
              && rx_msg.granule_seq[MsgLimit-BeatGranules] != rx_msg.granule_seq[MsgLimit-1]) begin
            crossing_seen++;
          end
        end
        finish_message(rx_msg, 1);
        rx_open = 0;
      end
    end
    if (count == 0 && !flit.body.cut.valid) begin
      fail("data flit without granules or cut mark");
    end
    granules_sent += count;
    flits_sent++;
    if (count < DataSlots) begin
      partial_flits++;
    end
    offer_seen = 0;
  endtask

  task automatic model_reinit();
    rx_open = 0;
    for (int s = 0; s < NumSources; s++) begin
      boundary[s] = popped[s] + expected[s].size();
    end
    expected_seq = 0;
    offer_seen   = 0;
    for (int v = 0; v < NumVcs; v++) begin
      received[v] = 0;
      freed[v] = 0;
      given[v] = 0;
      buffer_size[v] = buffer_next[v];
    end
  endtask

  task automatic model_reset();
    model_reinit();
    for (int s = 0; s < NumSources; s++) begin
      expected[s].delete();
      popped[s]   = 0;
      boundary[s] = 0;
    end
    in_state = InIdle;
    keep_due = 0;
    over_due = 0;
    framing_due = 0;
    beat_taken = 0;
  endtask

  // Monitor and reference model
  always @(posedge clk) begin
    if (!rst_n) begin
      if (s_axis_rsp.tready || s_vc_ready != '0 || result_ready || flit.valid) begin
        fail("interface ready or valid while in reset");
      end
      beat_taken = 0;
    end else begin
      cycle++;
      if (cycle > MaxCycles) begin
        fail("watchdog expired");
      end
      if (flit.valid && flit_ready || pending_messages() == 0) begin
        last_progress = cycle;
      end else if (cycle - last_progress > StallLimit) begin
        fail("no flit sent for too long with messages pending");
      end

      // Compare event pulses with the beat rules of the previous cycle
      if (tkeep_error !== keep_due || overlength !== over_due || framing_error !== framing_due)
      begin
        fail($sformatf(
             "events keep %0d over %0d framing %0d, expected %0d %0d %0d",
             tkeep_error,
             overlength,
             framing_error,
             keep_due,
             over_due,
             framing_due
             ));
      end
      keep_count += int'(keep_due);
      over_count += int'(over_due);
      framing_count += int'(framing_due);
      keep_due = 0;
      over_due = 0;
      framing_due = 0;
      lost_seen += int'(lost_message);

      // Check the promise and take the beat
      if (s_axis_req.tvalid && !s_axis_req.tuser[TuserStart] && in_state != InIdle
          && in_promised && !s_axis_rsp.tready) begin
        fail("TREADY dropped inside a promised message");
      end
      // An offered start beat ends the open message, taken or not, and is counted also right
      // after a cut at 32 granules
      if (s_axis_req.tvalid && s_axis_req.tuser[TuserStart]
          && (in_state == InOpen || in_state == InFull)) begin
        if (in_state == InOpen) begin
          in_msg.cut = 1;
          cut_count++;
        end
        framing_due = 1;
        in_state = InIdle;
      end
      beat_taken = s_axis_req.tvalid && s_axis_rsp.tready;
      if (beat_taken) begin
        ingest_beat();
      end

      // Take a result
      if (result_valid) begin
        Message msg;
        if (!result_ready) begin
          fail("result pushed without room");
        end
        msg = new;
        msg.vc = int'(VcReduction);
        msg.source = ResultSource;
        msg.start_cycle = cycle;
        for (int g = 0; g < RedMsgGranules; g++) begin
          msg.data.push_back(result[g*GranuleBits+:GranuleBits]);
        end
        expected[ResultSource].push_back(msg);
      end

      // Check and take flits
      if (!link.data_enable && flit.valid) begin
        fail("data flit offered while data is disabled");
      end
      if (flit.valid && (!offer_seen || int'(flit.seq) != offer_seq)) begin
        offer_seen  = 1;
        offer_seq   = int'(flit.seq);
        offer_cycle = cycle;
      end
      if (flit.valid && flit_ready) begin
        take_flit();
      end
      if (((expected_seq - int'(ack_point)) & (SeqSpace - 1)) == WindowFlits) begin
        window_full_cycles++;
      end
      for (int v = 0; v < NumVcs; v++) begin
        if (given[v] - received[v] < MsgLimit && expected[v].size() != 0) begin
          credit_wait_cycles++;
        end
      end

      if (link.reinit) begin
        model_reinit();
      end
    end
  end

  // Link, replay, credit and result stimulus
  always @(negedge clk) begin
    if (rst_n) begin
      link.reinit = 1'b0;
      rx_ctl = '0;
      if (reinit_request) begin
        reinit_request = 0;
        link.reinit = 1'b1;
        link.data_enable = 1'b0;
        link.peer_engine_mode = engine_request;
        ack_point = '0;
        hold_left = 0;
        down_left = $urandom_range(40, 4);
      end else if (down_left > 0) begin
        down_left--;
        link.data_enable = 1'b0;
      end else if (drop_per_10k != 0 && $urandom_range(9999, 0) < drop_per_10k) begin
        down_left = $urandom_range(30, 1);
        link.data_enable = 1'b0;
      end else begin
        link.data_enable = 1'b1;
      end

      // Replay acceptance
      ready_toggle = !ready_toggle;
      case (ready_mode)
        0: flit_ready = ($urandom_range(99, 0) < ready_pct);
        1: flit_ready = ready_toggle;
        default: flit_ready = 1'b1;
      endcase

      // Acknowledge some of what was sent
      if (!link.reinit) begin
        if (hold_left > 0) begin
          hold_left--;
        end else if (hold_per_10k != 0 && $urandom_range(9999, 0) < hold_per_10k) begin
          hold_left = $urandom_range(900, 300);
        end else if ($urandom_range(99, 0) < ack_pct) begin
          int outstanding;
          outstanding = (expected_seq - int'(ack_point)) & (SeqSpace - 1);
          ack_point   = ack_point + SeqBits'($urandom_range(outstanding, 0));
        end
      end

      // Free receive buffer space and advertise limits
      if (!link.reinit) begin
        for (int v = 0; v < NumVcs; v++) begin
          longint space;
          longint amount;
          space  = received[v] - freed[v];
          amount = longint'($urandom_range(free_rate, 0));
          freed[v] += (space < amount) ? space : amount;
        end
        if ($urandom_range(99, 0) < advert_pct) begin
          if (!(advert_vc == int'(VcReduction) && link.peer_engine_mode)) begin
            if (freed[advert_vc] + buffer_size[advert_vc] > given[advert_vc]) begin
              given[advert_vc] = freed[advert_vc] + buffer_size[advert_vc];
            end
            rx_ctl.valid = 1'b1;
            rx_ctl.header.credit_vc = 2'(advert_vc);
            rx_ctl.header.credit_limit = CreditBits'(given[advert_vc] % CreditSpace);
          end
          advert_vc = (advert_vc + 1) % NumVcs;
        end
      end

      // Push results
      result_valid = 1'b0;
      if (result_pct != 0 && result_ready && $urandom_range(99, 0) < result_pct) begin
        result_valid = 1'b1;
        for (int g = 0; g < RedMsgGranules; g++) begin
          result[g*GranuleBits+:GranuleBits] = random_granule();
        end
      end
    end
  end

  // Stream driver
  task automatic send_beat(input logic [BeatBits-1:0] data, input logic [BeatBytes-1:0] keep,
                           input bit last, input logic [TuserBits-1:0] user);
    s_axis_req.tvalid = 1'b1;
    s_axis_req.tdata  = data;
    s_axis_req.tkeep  = keep;
    s_axis_req.tlast  = last;
    s_axis_req.tuser  = user;
    do begin
      @(negedge clk);
    end while (!beat_taken);
    s_axis_req.tvalid = 1'b0;
    while (gap_pct != 0 && $urandom_range(
      99, 0
    ) < gap_pct) begin
      @(negedge clk);
    end
  endtask

  task automatic send_message(input int vc, input int granules, input bit wait_ready,
                              input bit close, input int fault);
    int beats;
    beats = (granules + BeatGranules - 1) / BeatGranules;
    while (wait_ready && !s_vc_ready[vc]) begin
      @(negedge clk);
    end
    for (int b = 0; b < beats; b++) begin
      logic [ BeatBits-1:0] data;
      logic [BeatBytes-1:0] keep;
      logic [TuserBits-1:0] user;
      bit                   last;
      int                   count;
      for (int g = 0; g < BeatGranules; g++) begin
        data[g*GranuleBits+:GranuleBits] = random_granule();
      end
      last  = close && (b == beats - 1);
      count = (b == beats - 1) ? granules - BeatGranules * b : BeatGranules;
      keep  = '0;
      for (int i = 0; i < count * GranuleBytes; i++) begin
        keep[i] = 1'b1;
      end
      if (b == beats - 1) begin
        case (fault)
          1: begin
            for (int i = $urandom_range(GranuleBytes - 1, 1); i < GranuleBytes; i++) begin
              keep[(count-1)*GranuleBytes+i] = 1'b0;
            end
          end
          2: keep[$urandom_range(count*GranuleBytes-1, 0)] = 1'b0;
          3: keep = '0;
          default: ;
        endcase
      end
      if (fault == 4 && b == 0 && beats > 1) begin
        keep[$urandom_range(BeatBytes-1, 0)] = 1'b0;
      end
      user = '0;
      user[1:0] = 2'(vc);
      user[TuserStart] = (b == 0);
      send_beat(data, keep, last, user);
    end
  endtask

  // Send beats without the start bit, the last with TLAST
  task automatic send_tail(input int vc, input int beats);
    for (int b = 0; b < beats; b++) begin
      logic [ BeatBits-1:0] data;
      logic [TuserBits-1:0] user;
      for (int g = 0; g < BeatGranules; g++) begin
        data[g*GranuleBits+:GranuleBits] = random_granule();
      end
      user = '0;
      user[1:0] = 2'(vc);
      send_beat(data, '1, b == beats - 1, user);
    end
  endtask

  function automatic int pick_vc();
    int vc;
    do begin
      vc = $urandom_range(NumVcs - 1, 0);
    end while (!vc_mask[vc]);
    return vc;
  endfunction

  function automatic int pick_length();
    case (len_mode)
      1: return MsgLimit;
      2: return 1;
      default: return ($urandom_range(3, 0) == 0) ? MsgLimit : $urandom_range(MsgLimit, 1);
    endcase
  endfunction

  task automatic drive_item();
    int kind;
    int roll;
    kind = ItemNormal;
    if (mixed_items) begin
      roll = $urandom_range(99, 0);
      if (roll < 5) kind = ItemBadKeep;
      else if (roll < 9) kind = ItemOverlong;
      else if (roll < 13) kind = ItemCut;
      else if (roll < 16) kind = ItemStray;
    end
    case (kind)
      ItemBadKeep: send_message(pick_vc(), pick_length(), 1, 1, $urandom_range(4, 1));
      ItemOverlong: send_message(pick_vc(), $urandom_range(60, MsgLimit + 1), 1, 1, 0);
      ItemCut: begin
        send_message(pick_vc(), BeatGranules * $urandom_range(MsgLimit / BeatGranules, 1), 1, 0, 0);
        send_message(pick_vc(), pick_length(), 0, 1, 0);
      end
      ItemStray: begin
        logic [ BeatBits-1:0] data;
        logic [TuserBits-1:0] user;
        for (int g = 0; g < BeatGranules; g++) begin
          data[g*GranuleBits+:GranuleBits] = random_granule();
        end
        user = '0;
        user[1:0] = 2'(pick_vc());
        send_beat(data, '1, $urandom_range(1, 0) == 1, user);
      end
      default: send_message(pick_vc(), pick_length(), 1, 1, 0);
    endcase
  endtask

  bit driver_busy = 0;
  initial begin
    s_axis_req = '0;
    @(negedge clk);
    forever begin
      if (drive_on && rst_n) begin
        driver_busy = 1;
        drive_item();
        driver_busy = 0;
      end else begin
        @(negedge clk);
      end
    end
  end

  // Reference arbitration: the source holding the turn keeps it for its weight in messages,
  // then the turn passes to the next source in order that has a message
  function automatic void arbitrate(input int waiting[NumSources], input int weight[NumSources],
                                    input int turn, input int left, ref int order[$]);
    int total;
    total = 0;
    for (int s = 0; s < NumSources; s++) begin
      total += waiting[s];
    end
    while (total > 0) begin
      if (waiting[turn] > 0 && left > 0) begin
        left--;
      end else begin
        for (int k = 1; k <= NumSources; k++) begin
          if (waiting[(turn+k)%NumSources] > 0) begin
            turn = (turn + k) % NumSources;
            break;
          end
        end
        left = (weight[turn] == 0 ? 1 : weight[turn]) - 1;
      end
      order.push_back(turn);
      waiting[turn]--;
      total--;
    end
  endfunction

  // Test sequence helpers
  task automatic set_ample_link();
    ready_mode = 2;
    ack_pct = 100;
    hold_per_10k = 0;
    free_rate = 64;
    advert_pct = 100;
    drop_per_10k = 0;
    gap_pct = 0;
  endtask

  task automatic reset_stats(input int phase);
    stats_phase = phase;
    lat_min[phase] = 1 << 30;
    lat_max[phase] = 0;
    lat_sum[phase] = 0;
    lat_count[phase] = 0;
  endtask

  // Stop the driver and wait until every accepted message has left
  task automatic drain(input string what);
    longint start;
    drive_on = 0;
    while (driver_busy) begin
      @(negedge clk);
    end
    result_pct = 0;
    set_ample_link();
    start = cycle;
    while (pending_messages() != 0 && cycle - start < 20000) begin
      @(negedge clk);
      if (pending_messages() != 0 && (cycle - start) % 1000 == 999) begin
        // Messages below a re-initialization boundary never come once the queues are empty
        bit only_lost;
        only_lost = 1;
        for (int s = 0; s < NumSources; s++) begin
          if (popped[s] + expected[s].size() > boundary[s]) begin
            only_lost = 0;
          end
        end
        if (only_lost) begin
          break;
        end
      end
    end
    repeat (60) @(negedge clk);
    for (int s = 0; s < NumSources; s++) begin
      while (expected[s].size() != 0) begin
        if (popped[s] >= boundary[s]) begin
          fail($sformatf("%s: source %0d has %0d messages never sent", what, s, expected[s].size()
               ));
        end
        void'(expected[s].pop_front());
        popped[s]++;
        lost_skipped++;
      end
    end
    if (rx_open) begin
      fail($sformatf("%s: a message is still open on the link", what));
    end
    $display("[%0d] %s drained: %0d messages, %0d results, %0d flits", cycle, what, delivered,
             results_delivered, flits_sent);
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  // Counts compared by the directed cases at 32 granules: overlength and framing events, cuts
  // at the 32nd granule and tail beats dropped by the model, and 32-granule messages seen on
  // the link whole or closed by a cut mark
  localparam int TallyCount = 6;
  typedef int tally_t[TallyCount];
  string tally_names[TallyCount] = '{
    "overlength", "framing_error", "cuts at 32", "tail beats dropped", "whole at 32", "marked at 32"
  };

  function automatic tally_t tally();
    tally_t now;
    now = '{over_count, framing_count, limit_cut_count, tail_dropped, whole_limit_seen,
            cut_limit_seen};
    return now;
  endfunction

  // Drain the case and compare what changed with what the rule gives
  task automatic check_case(input string name, input tally_t earlier, input tally_t want);
    tally_t now;
    drain(name);
    now = tally();
    for (int i = 0; i < TallyCount; i++) begin
      if (now[i] - earlier[i] != want[i]) begin
        fail($sformatf("%s: %s changed by %0d, expected %0d", name, tally_names[i],
                       now[i] - earlier[i], want[i]));
      end
    end
  endtask

  // Test sequence
  initial begin
    longint first_cycle;
    longint first_granules;
    real    rate;
    real    rate_always;
    real    rate_mixed;
    real    rate_results;

    // Give the asynchronous reset an edge whatever the random initial state
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    result_valid = 1'b0;
    result = '0;
    ctrl = '0;
    for (int v = 0; v < NumVcs; v++) begin
      ctrl.vc_weight[v] = 4'd1;
      buffer_next[v] = 2048;
      buffer_size[v] = 2048;
      received[v] = 0;
      freed[v] = 0;
      given[v] = 0;
    end
    link = '0;
    rx_ctl = '0;
    ack_point = '0;
    flit_ready = 1'b0;
    for (int s = 0; s < NumSources; s++) begin
      popped[s]   = 0;
      boundary[s] = 0;
    end
    for (int p = 0; p < 3; p++) begin
      reset_stats(p);
    end
    set_ample_link();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    $display("[%0d] reset released, Sec=%0d, %0d data slots per flit", cycle, Sec, DataSlots);

    // Latency with an idle packer
    reset_stats(0);
    wait_cycles(40);
    for (int v = 0; v < NumVcs; v++) begin
      for (int n = 1; n <= MsgLimit; n += 15) begin
        vc_mask  = 1 << v;
        len_mode = 2;
        send_message(v, n, 1, 1, 0);
        wait_cycles(30);
      end
    end
    result_pct = 100;
    wait_cycles(1);
    result_pct = 0;
    wait_cycles(30);
    $display(
      "[%0d] idle latency, first beat to flit offered: min %0d max %0d cycles (%0d messages)",
      cycle, lat_min[0], lat_max[0], lat_count[0]);
    $display("[%0d] idle latency, result push to flit offered: %0d cycles", cycle, result_lat_max);
    if (lat_count[0] != 4 * 3 || lat_max[0] > LatencyBudget) begin
      fail($sformatf("idle latency %0d over the budget of %0d", lat_max[0], LatencyBudget));
    end

    reset_stats(1);

    // Weighted round robin: stall the packer behind two VC 3 messages, queue two messages on
    // every other source, then release it and compare the order of the messages sent
    begin
      int waiting[NumSources];
      int weight[NumSources];
      int order[$];
      int weights[NumVcs];
      weights = '{2, 1, 3, 1};
      for (int v = 0; v < NumVcs; v++) begin
        ctrl.vc_weight[v] = 4'(weights[v]);
        weight[v] = weights[v];
      end
      weight[ResultSource] = weights[VcReduction];
      down_left = 1 << 30;
      wait_cycles(2);
      send_message(3, MsgLimit, 1, 1, 0);
      send_message(3, MsgLimit, 1, 1, 0);
      wait_cycles(20);
      for (int v = 0; v < NumVcs - 1; v++) begin
        send_message(v, 1, 1, 1, 0);
        send_message(v, 1, 1, 1, 0);
      end
      result_pct = 100;
      wait_cycles(2);
      result_pct = 0;
      wait_cycles(20);
      order_log.delete();
      down_left = 0;
      wait_cycles(100);
      for (int s = 0; s < NumSources; s++) begin
        waiting[s] = 2;
      end
      waiting[3] = 0;
      arbitrate(waiting, weight, 3, 0, order);
      order.push_front(3);
      order.push_front(3);
      $display("[%0d] arbitration order %p, expected %p", cycle, order_log, order);
      if (order_log != order) begin
        fail("weighted round-robin order differs from the reference");
      end
      for (int v = 0; v < NumVcs; v++) begin
        ctrl.vc_weight[v] = 4'd1;
      end
    end

    // Weighted round robin past the weight: VC 0 (weight 2) is refilled while the link is
    // slow, so it always has a message at each pick, and VC 1 waits with two messages. VC 0
    // must give up the turn after two messages in a row while VC 1 is waiting.
    begin
      int weights[NumVcs];
      int run;
      int longest;
      int last_vc1;
      int vc1_count;
      weights = '{2, 1, 1, 1};
      for (int v = 0; v < NumVcs; v++) begin
        ctrl.vc_weight[v] = 4'(weights[v]);
      end
      down_left = 1 << 30;
      wait_cycles(2);
      send_message(3, MsgLimit, 1, 1, 0);
      send_message(3, MsgLimit, 1, 1, 0);
      wait_cycles(20);
      send_message(1, BeatGranules, 1, 1, 0);
      send_message(1, BeatGranules, 1, 1, 0);
      send_message(0, BeatGranules, 1, 1, 0);
      send_message(0, BeatGranules, 1, 1, 0);
      wait_cycles(20);
      order_log.delete();
      ready_mode = 0;
      ready_pct  = 5;
      down_left  = 0;
      for (int i = 0; i < 6; i++) begin
        send_message(0, BeatGranules, 1, 1, 0);
      end
      wait_cycles(3000);
      ready_mode = 2;

      // Find the longest run of VC 0 messages ahead of the last VC 1 message
      last_vc1  = -1;
      vc1_count = 0;
      for (int i = 0; i < order_log.size(); i++) begin
        if (order_log[i] == 1) begin
          last_vc1 = i;
          vc1_count++;
        end
      end
      run     = 0;
      longest = 0;
      for (int i = 0; i < last_vc1; i++) begin
        run     = (order_log[i] == 0) ? run + 1 : 0;
        longest = (run > longest) ? run : longest;
      end
      $display("[%0d] weighted order with VC 0 refilled %p, longest VC 0 run %0d", cycle,
               order_log, longest);
      if (vc1_count != 2 || longest > weights[0]) begin
        fail($sformatf("VC 0 kept the turn for %0d messages against a weight of %0d",
                       longest, weights[0]));
      end
      for (int v = 0; v < NumVcs; v++) begin
        ctrl.vc_weight[v] = 4'd1;
      end
    end

    // Directed cases at 32 granules on every VC: whole with TLAST, cut then a start beat on
    // the same VC and on another, cut then two more beats up to TLAST
    for (int v = 0; v < NumVcs; v++) begin
      int     other;
      tally_t earlier;
      other = (v + 1) % NumVcs;
      earlier = tally();
      send_message(v, MsgLimit, 1, 1, 0);
      check_case($sformatf("VC %0d, 32 granules with TLAST", v), earlier, '{0, 0, 0, 0, 1, 0});
      earlier = tally();
      send_message(v, MsgLimit, 1, 0, 0);
      send_message(v, 5, 1, 1, 0);
      check_case($sformatf("VC %0d, 32 granules then a start on its VC", v), earlier,
                 '{0, 1, 1, 0, 0, 1});
      earlier = tally();
      send_message(v, MsgLimit, 1, 0, 0);
      send_message(other, 3, 1, 1, 0);
      check_case($sformatf("VC %0d, 32 granules then a start on VC %0d", v, other), earlier,
                 '{0, 1, 1, 0, 0, 1});
      earlier = tally();
      send_message(v, MsgLimit, 1, 0, 0);
      send_tail(v, 2);
      check_case($sformatf("VC %0d, 32 granules then two beats to TLAST", v), earlier,
                 '{1, 0, 1, 2, 0, 1});
    end

    // Cut at 32 granules after a lead message of every length. The link is held while the
    // messages queue, so the cut message starts at slot lead of the flit after a filler.
    for (int lead = 1; lead < DataSlots; lead++) begin
      int     v;
      int     other;
      tally_t earlier;
      v = lead % NumVcs;
      other = (v + 1) % NumVcs;
      earlier = tally();
      down_left = 1 << 30;
      wait_cycles(2);
      send_message(other, 1, 1, 1, 0);
      wait_cycles(6);
      send_message(other, lead, 1, 1, 0);
      send_message(v, MsgLimit, 1, 0, 0);
      wait_cycles(6);
      down_left = 0;
      if (lead % 2 == 0) begin
        send_message(v, 3, 1, 1, 0);
        check_case($sformatf("lead %0d, VC %0d cut then a start", lead, v), earlier,
                   '{0, 1, 1, 0, 0, 1});
      end else begin
        send_tail(v, 2);
        check_case($sformatf("lead %0d, VC %0d cut then two beats", lead, v), earlier,
                   '{1, 0, 1, 2, 0, 1});
      end
    end
    $display("[%0d] cuts at 32 granules with the last beat across flits after a second-half start: %0d",
             cycle, crossing_seen);
    if (crossing_seen == 0) begin
      fail("no cut message at 32 granules had its last beat across a flit boundary");
    end

    // Throughput on one VC at full rate, one flit taken per slot
    reset_stats(1);
    vc_mask = 4'h1;
    len_mode = 1;
    ready_mode = 1;
    drive_on = 1;
    wait_cycles(400);
    first_cycle = cycle;
    first_granules = granules_sent;
    partial_flits = 0;
    wait_cycles(4000);
    rate = real'(granules_sent - first_granules) / (real'(cycle - first_cycle) / 2.0);
    $display(
      "[%0d] one VC, one flit per slot: %0.3f granules per flit slot, %0d partly filled flits",
      cycle, rate, partial_flits);
    if (rate < real'(DataSlots) - 0.01 || partial_flits != 0) begin
      fail($sformatf("throughput %0.3f below %0d granules per slot", rate, DataSlots));
    end

    // Same stream with the replay always ready
    ready_mode = 2;
    wait_cycles(200);
    first_cycle = cycle;
    first_granules = granules_sent;
    wait_cycles(2000);
    rate_always = real'(granules_sent - first_granules) / (real'(cycle - first_cycle) / 2.0);
    $display("[%0d] one VC, replay always ready: %0.3f granules per two cycles", cycle,
             rate_always);

    // All VCs and results at full rate
    ready_mode = 1;
    vc_mask = 4'hF;
    result_pct = 20;
    wait_cycles(200);
    first_cycle = cycle;
    first_granules = granules_sent;
    wait_cycles(3000);
    rate_mixed = real'(granules_sent - first_granules) / (real'(cycle - first_cycle) / 2.0);
    $display("[%0d] four VCs and results, one flit per slot: %0.3f granules per flit slot", cycle,
             rate_mixed);
    drain("throughput");

    // Results alone
    ready_mode = 1;
    result_pct = 100;
    wait_cycles(200);
    first_cycle = cycle;
    first_granules = granules_sent;
    wait_cycles(2000);
    rate_results = real'(granules_sent - first_granules) / (real'(cycle - first_cycle) / 2.0);
    $display("[%0d] results alone: %0.3f granules per flit slot", cycle, rate_results);
    drain("results");

    // Random traffic with credit, window, link and framing events
    reset_stats(2);
    len_mode = 0;
    vc_mask = 4'hF;
    mixed_items = 1;
    drive_on = 1;
    for (int epoch = 0; epoch < 24; epoch++) begin
      ready_mode = $urandom_range(2, 0);
      ready_pct = $urandom_range(90, 20);
      gap_pct = $urandom_range(30, 0);
      ack_pct = $urandom_range(100, 5);
      hold_per_10k = (epoch % 4 == 1) ? 30 : 0;
      free_rate = $urandom_range(12, 1);
      advert_pct = $urandom_range(100, 20);
      result_pct = $urandom_range(10, 0);
      drop_per_10k = (epoch % 3 == 2) ? 20 : 0;
      for (int v = 0; v < NumVcs; v++) begin
        ctrl.vc_weight[v] = 4'($urandom_range(15, 0));
      end
      if (epoch % 4 == 3) begin
        for (int v = 0; v < NumVcs; v++) begin
          buffer_next[v] = $urandom_range(300, MsgLimit);
        end
        engine_request = (epoch == 11);
        reinit_request = 1;
        $display("[%0d] re-initialization, peer engine mode %0d", cycle, engine_request);
      end
      wait_cycles($urandom_range(4000, 2000));
      $display("[%0d] epoch %0d: %0d messages, %0d results, %0d flits, %0d lost so far", cycle,
               epoch, delivered, results_delivered, flits_sent, lost_seen);
    end
    mixed_items = 0;
    drain("random");
    wait_cycles(100);
    if (lost_seen != lost_skipped) begin
      fail($sformatf("lost_message pulses %0d, messages lost %0d", lost_seen, lost_skipped));
    end
    if (window_full_cycles == 0) begin
      fail("the 256-flit window never filled");
    end
    $display("[%0d] random latency, first beat to flit offered: min %0d avg %0.1f max %0d", cycle,
             lat_min[2], real'(lat_sum[2]) / real'(lat_count[2]), lat_max[2]);

    // Core reset in mid-traffic
    drive_on = 1;
    mixed_items = 1;
    result_pct = 5;
    ready_mode = 0;
    wait_cycles(600);
    @(negedge clk);
    rst_n = 1'b0;
    model_reset();
    wait_cycles(3);
    rst_n = 1'b1;
    ack_point = '0;
    $display("[%0d] core reset in mid-traffic", cycle);
    lost_seen = 0;
    lost_skipped = 0;
    wait_cycles(3000);
    mixed_items = 0;
    drain("after reset");
    if (lost_seen != 0 || lost_skipped != 0) begin
      fail("messages lost after a reset");
    end

    $display("summary: %0d messages, %0d results, %0d flits, %0d cut", delivered,
             results_delivered, flits_sent, cut_count);
    $display("summary: %0d tkeep errors, %0d overlength, %0d framing errors", keep_count,
             over_count, framing_count);
    $display("summary: window full for %0d cycles, credit below one message for %0d VC-cycles",
             window_full_cycles, credit_wait_cycles);
    $display("summary: latency %0d cycles idle, throughput %0.3f granules per flit slot on one VC",
             lat_max[0], rate);
    $display("summary: %0d cut marks in the flit of the last granule, %0d in the next flit",
             mark_same, mark_next);
    $display("summary: %0d messages cut at 32 granules, %0d whole at 32, %0d tail beats dropped",
             cut_limit_seen, whole_limit_seen, tail_dropped);
    if (keep_count == 0 || over_count == 0 || framing_count == 0 || cut_count == 0) begin
      fail("a stream rule was never exercised");
    end
    if (mark_same == 0 || mark_next == 0) begin
      fail("cut marks were not sent in both placements");
    end
    $display("PASS tb_tx_pack");
    $finish;
  end

endmodule
