// Link protocol directed testbench

// Records keep whole structs and DUT probes read a few fields of wide state
/* verilator lint_off UNUSEDSIGNAL */
module tb_protocol;
  import lmg_pkg::*;

  localparam int ClockPeriod = 10;
  localparam int Delay = 16;
  localparam int SeqSpace = 1 << SeqBits;
  localparam int CreditSpace = 1 << CreditBits;
  localparam int Buffer = 2048;
  localparam int DownCycles = 30;
  localparam int WatchdogCycles = 200000;
  localparam int MaxGranules = 6;
  localparam int FillVc = 2;
  localparam int FillMessages = 90;

  typedef enum int {
    LsmActive,
    LsmDown,
    LsmResync
  } lsm_e;

  typedef struct {
    int                  due;
    logic [FlitBits-1:0] data;
    bit                  good;
    int                  ext;
  } wire_t;

  typedef struct {
    int id;
    int vc;
    int granules;
    int ext;
    bit cut;
  } msg_t;

  typedef struct {
    int flit_sent;
    int replay;
    int go_back_n;
    int timer_expiry;
    int nak_received;
    int flit_received;
    int duplicate;
    int out_of_window;
    int nak_sent;
    int lost_message;
  } count_t;

  // Clock and reset
  logic clk;
  logic rst_n = 1'b0;

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  // Endpoint A sends data to endpoint B, B sends null flits back
  lmg_tx_flit_t new_flit_a, new_flit_b;
  logic new_ready_a, new_ready_b;
  lmg_rx_ctl_t rx_ctl_a, rx_ctl_b;
  lmg_rx_flit_t rx_flit_a, rx_flit_b;
  lmg_rx_adv_t adv_a, adv_b;
  logic nak_taken_a, nak_taken_b;
  lmg_link_ctl_t link_a, link_b;
  lmg_port_ctrl_t ctrl;
  lmg_half_t tx_half_a, tx_half_b;
  logic [SeqBits-1:0] ack_point_a, ack_point_b;
  logic retrain_request_a, retrain_request_b;
  logic flit_sent_a, flit_sent_b;
  logic replay_a, replay_b;
  logic go_back_n_a, go_back_n_b;
  logic timer_expiry_a, timer_expiry_b;
  logic nak_received_a, nak_received_b;
  lmg_axis_req_t m_axis_req_a, m_axis_req_b;
  lmg_axis_rsp_t m_axis_rsp_a, m_axis_rsp_b;
  lmg_granule_t [SlotsPerHalf-1:0] red_granules_a, red_granules_b;
  logic [SeqBits-1:0] release_a, release_b;
  // No in-order stage here: every presented flit passes at once, as without security
  logic stage_valid_a, stage_valid_b;
  lmg_body_t stage_body_a, stage_body_b;
  logic flit_received_a, flit_received_b;
  logic duplicate_a, duplicate_b;
  logic out_of_window_a, out_of_window_b;
  logic nak_sent_a, nak_sent_b;
  logic lost_message_a, lost_message_b;
  logic [NumVcs-1:0] vc_ready_a, vc_ready_b;

  lmg_replay u_replay_a (
      .clk            (clk),
      .rst_n          (rst_n),
      .new_flit       (new_flit_a),
      .new_ready      (new_ready_a),
      .rx_ctl         (rx_ctl_a),
      .adv            (adv_a),
      .nak_taken      (nak_taken_a),
      .link           (link_a),
      .ctrl           (ctrl),
      .tx_half        (tx_half_a),
      .ack_point      (ack_point_a),
      .retrain_request(retrain_request_a),
      .flit_sent      (flit_sent_a),
      .replay         (replay_a),
      .go_back_n      (go_back_n_a),
      .timer_expiry   (timer_expiry_a),
      .nak_received   (nak_received_a)
  );

  lmg_rx_order #(
      .BufferGranules(Buffer)
  ) u_rx_a (
      .clk          (clk),
      .rst_n        (rst_n),
      .rx_flit      (rx_flit_a),
      .link         (link_a),
      .ctrl         (ctrl),
      .adv          (adv_a),
      .nak_taken    (nak_taken_a),
      .m_axis_req   (m_axis_req_a),
      .m_axis_rsp   (m_axis_rsp_a),
      .m_vc_ready   (vc_ready_a),
      .red_granules (red_granules_a),
      .release_seq  (release_a),
      .stage_ready  (2'b11),
      .stage_valid  (stage_valid_a),
      .stage_body   (stage_body_a),
      .verdict_pass (1'b1),
      .plain_valid  (stage_valid_a),
      .plain_body   (stage_body_a),
      .peek_seq     ('0),
      .peek_held    (),
      .peek_slot    (),
      .next_valid   (),
      .next_slot    (),
      .held_slots   (),
      .flit_received(flit_received_a),
      .duplicate    (duplicate_a),
      .out_of_window(out_of_window_a),
      .nak_sent     (nak_sent_a),
      .lost_message (lost_message_a)
  );

  lmg_replay u_replay_b (
      .clk            (clk),
      .rst_n          (rst_n),
      .new_flit       (new_flit_b),
      .new_ready      (new_ready_b),
      .rx_ctl         (rx_ctl_b),
      .adv            (adv_b),
      .nak_taken      (nak_taken_b),
      .link           (link_b),
      .ctrl           (ctrl),
      .tx_half        (tx_half_b),
      .ack_point      (ack_point_b),
      .retrain_request(retrain_request_b),
      .flit_sent      (flit_sent_b),
      .replay         (replay_b),
      .go_back_n      (go_back_n_b),
      .timer_expiry   (timer_expiry_b),
      .nak_received   (nak_received_b)
  );

  lmg_rx_order #(
      .BufferGranules(Buffer)
  ) u_rx_b (
      .clk          (clk),
      .rst_n        (rst_n),
      .rx_flit      (rx_flit_b),
      .link         (link_b),
      .ctrl         (ctrl),
      .adv          (adv_b),
      .nak_taken    (nak_taken_b),
      .m_axis_req   (m_axis_req_b),
      .m_axis_rsp   (m_axis_rsp_b),
      .m_vc_ready   (vc_ready_b),
      .red_granules (red_granules_b),
      .release_seq  (release_b),
      .stage_ready  (2'b11),
      .stage_valid  (stage_valid_b),
      .stage_body   (stage_body_b),
      .verdict_pass (1'b1),
      .plain_valid  (stage_valid_b),
      .plain_body   (stage_body_b),
      .peek_seq     ('0),
      .peek_held    (),
      .peek_slot    (),
      .next_valid   (),
      .next_slot    (),
      .held_slots   (),
      .flit_received(flit_received_b),
      .duplicate    (duplicate_b),
      .out_of_window(out_of_window_b),
      .nak_sent     (nak_sent_b),
      .lost_message (lost_message_b)
  );

  // Testbench state
  int cyc = 0;
  string scenario = "reset";
  lsm_e lsm[2];
  bit exit_pending[2];
  int down_until[2];
  bit hold_b;

  // Re-initialization of each end
  bit reinit_due[2];
  bit reinit_now[2];
  bit new_link[2];
  int reinit_cycle[2];
  int dropped[2];
  int taken_checked[2];

  wire_t ab_q[$];
  wire_t ba_q[$];
  logic [HalfBits-1:0] first_a, first_b;
  bit first_a_ok, first_b_ok;

  // Source at A: one message per flit, within the credit limits from B
  int next_ext;
  int src_budget;
  int src_vc;
  int src_min;
  int src_max;
  bit offering;
  msg_t offer;
  int msg_id;
  int limit_a[NumVcs];
  int sent_a[NumVcs];
  int ext_of_seq[SeqSpace];
  msg_t exp_q[NumVcs][$];

  // Loss control
  int lose_n[int];
  int fwd_count[int];
  int cut_delivered = 0;
  int cut_replayed = 0;
  bit lost_ext[int];
  int resend_cycles[int][$];
  bit lose_rev_nak;
  int lose_rev_nak_seq;
  int rev_nak_lost;
  int lose_rev_until;
  int rev_lost;
  int rev_nak_delivered;

  // What B has received and sent
  int arrive_b[int];
  int ref_rel_b;
  int nak_b_count[int];
  int nak_b_log[$];
  bit prev_b_nak;
  bit ack_due_at_prev;
  logic [SeqBits-1:0] last_ack_b;
  bit watch_b_first;
  bit got_b_first;
  lmg_header_t b_first;
  int b_resync_nak;

  // Delivery at B
  bit open_msg[NumVcs];
  msg_t cur_msg[NumVcs];
  int cur_pos[NumVcs];
  int delivered;
  int first_msg;
  int out_granules[NumVcs];

  // Messages of the old link kept by B, and B's buffers at its re-initialization
  msg_t kept_q[NumVcs][$];
  int kept_granules[NumVcs];
  int kept_messages;
  int lost_old;
  int first_new_msg;
  int out_since_reinit[NumVcs];
  int held_at_reinit[NumVcs];
  int limit_at_reinit[NumVcs];
  logic [$clog2(Buffer):0] held_b[NumVcs];

  // Probe the occupancy of B's receive buffers
  for (genvar v = 0; v < NumVcs; v++) begin : g_held
    assign held_b[v] = u_rx_b.g_vc[v].u_buffer.occupancy;
  end

  // Go-back-N reference of rule 10 at A
  bit ref_on;
  int ref_ack;
  bit ref_pass;
  int ref_pass_start;
  int ref_nq[$];
  int ref_naks;
  int exp_gbn[$];
  int gbn_naks[$];
  int naks_to_a[int];

  // Event counts and coverage
  count_t cnt_a, cnt_b;
  int gbn_cycles[$];
  int expiry_cycles[$];
  bit cover_third_expiry;
  bit cover_pending_cancel;
  int held_at_retrain;
  int repeat_b;
  int wrap_expiry_ok;

  function automatic void fail(input string reason);
    $display("[%0d] FAIL %s: %s", cyc, scenario, reason);
    $fatal(1, "tb_protocol: %s: %s", scenario, reason);
  endfunction

  function automatic logic [GranuleBits-1:0] granule_value(input int id, input int k);
    return {32'hC0DE0000 | 32'(k), ~32'(id), 32'(k), 32'(id)};
  endfunction

  function automatic lmg_body_t make_body(input msg_t m);
    lmg_body_t body;
    body = '0;
    for (int i = 0; i < m.granules; i++) begin
      body.desc[i].valid = 1'b1;
      body.desc[i].vc = lmg_vc_e'(m.vc);
      body.desc[i].som = (i == 0);
      body.desc[i].eom = (i == m.granules - 1) && !m.cut;
      body.slots[i] = granule_value(m.id, i);
    end

    // A cut message ends with the mark instead of an end of message
    body.cut.valid = m.cut;
    body.cut.vc = lmg_vc_e'(m.vc);
    return body;
  endfunction

  function automatic int seq_dist(input int from, input int to);
    return (to - from + SeqSpace) % SeqSpace;
  endfunction

  function automatic int credit_room(input int vc);
    int room;
    room = (limit_a[vc] - sent_a[vc] + CreditSpace) % CreditSpace;
    return (room >= 1 && room <= CreditSpace / 2 - 1) ? room : 0;
  endfunction

  // Set the link state of one endpoint
  function automatic lmg_link_ctl_t link_of(input int e, input bit rewind);
    lmg_link_ctl_t l;
    l = '0;
    l.rewind = rewind;
    l.reinit = reinit_now[e];
    unique case (lsm[e])
      LsmActive: begin
        l.state = LinkActive;
        l.flit_enable = !(e == 1 && hold_b);
        l.data_enable = 1'b1;
      end
      LsmDown: l.state = LinkRetrain;
      default: begin
        l.state = LinkResync;
        l.flit_enable = 1'b1;
        l.resync = 1'b1;
      end
    endcase
    return l;
  endfunction

  function automatic string end_name(input int e);
    return e == 0 ? "A" : "B";
  endfunction

  // Check a header that end e takes after its re-initialization against the new link
  function automatic void check_taken(input int e, input lmg_header_t h);
    int peer;
    int vc;
    int freed;
    int free_space;
    int granted;
    int own_sent;
    int peer_sent;
    int seq_offset;
    string own;
    string other;
    peer = 1 - e;
    own = end_name(e);
    other = end_name(peer);
    vc = int'(h.credit_vc);
    if (!new_link[peer]) begin
      fail($sformatf("%s took a header sent before %s re-initialized", own, other));
    end

    // Compare the limit with what the peer has freed since its re-initialization
    freed = (peer == 1) ? out_since_reinit[vc] : 0;
    free_space = (peer == 1) ? Buffer - kept_granules[vc] : Buffer;
    granted = ((int'(h.credit_limit) - freed) % CreditSpace + CreditSpace) % CreditSpace;
    if (granted >= CreditSpace / 2) begin
      granted -= CreditSpace;
    end
    if (granted > free_space) begin
      fail($sformatf(
           {
             "%s took limit %0d for VC %0d, which grants %0d granules beyond the %0d that %s ",
             "freed since its re-initialization, but only %0d were free"
           },
           own,
           h.credit_limit,
           vc,
           granted,
           freed,
           other,
           free_space
           ));
    end

    // Accept only ACKs and sequences of flits sent on the new link
    own_sent  = (e == 0) ? next_ext : 0;
    peer_sent = (peer == 0) ? next_ext : 0;
    if (h.ack_type != AckNone && seq_dist(0, int'(h.ack_seq)) > own_sent) begin
      fail($sformatf(
           "%s took %s %0d after sending %0d flits since its re-initialization",
           own,
           h.ack_type == AckNak ? "NAK" : "ACK",
           h.ack_seq,
           own_sent
           ));
    end
    seq_offset = seq_dist(0, int'(h.seq));
    if (seq_offset > peer_sent || (h.data && seq_offset == peer_sent)) begin
      fail($sformatf(
           "%s took sequence %0d (data %0d) after %s sent %0d flits since its re-initialization",
           own,
           h.seq,
           h.data,
           other,
           peer_sent
           ));
    end
    taken_checked[e]++;
  endfunction

  // Restart the testbench state of one end in its re-initialization cycle
  function automatic void begin_link(input int e);
    reinit_cycle[e] = cyc;
    new_link[e] = 1'b1;
    $display("[%0d] endpoint %s re-initializes", cyc, end_name(e));
    if (e == 0) begin
      offering = 1'b0;
      next_ext = 0;
      foreach (ext_of_seq[i]) ext_of_seq[i] = i;
      fwd_count.delete();
      lose_n.delete();
      lost_ext.delete();
      resend_cycles.delete();
      first_new_msg = msg_id;
      for (int v = 0; v < NumVcs; v++) begin
        limit_a[v] = 0;
        sent_a[v]  = 0;
      end
    end else begin
      for (int v = 0; v < NumVcs; v++) begin
        held_at_reinit[v]   = int'(held_b[v]);
        limit_at_reinit[v]  = int'(adv_b.credit_limit[v]);
        out_since_reinit[v] = 0;
      end
      arrive_b.delete();
      ref_rel_b = 0;
      nak_b_count.delete();
      prev_b_nak = 1'b0;
      ack_due_at_prev = 1'b0;
      last_ack_b = '0;
    end
  endfunction

  // Check a header sent by B, built in cycle build
  function automatic void check_b_header(input lmg_header_t h, input int build);
    int ext;
    if (h.ack_type == AckNak) begin
      ext = ext_of_seq[h.ack_seq];
      nak_b_log.push_back(ext);
      nak_b_count[ext] = nak_b_count.exists(ext) ? nak_b_count[ext] + 1 : 1;
      $display("[%0d] B sends NAK %0d (flit %0d)", cyc, h.ack_seq, ext);
      if (nak_b_count[ext] > 1) begin
        fail($sformatf("flit %0d NAKed twice", ext));
      end
      if (arrive_b.exists(ext) && arrive_b[ext] <= build) begin
        fail($sformatf("NAK for flit %0d, which arrived in cycle %0d", ext, arrive_b[ext]));
      end
      if (!lost_ext.exists(ext)) begin
        fail($sformatf("NAK for flit %0d, which was never lost", ext));
      end
      if (h.resync) begin
        b_resync_nak++;
        fail($sformatf("NAK %0d in a resync header", h.ack_seq));
      end
      if (prev_b_nak && ack_due_at_prev) begin
        fail("two NAK headers in a row while an ACK is due");
      end
      prev_b_nak = 1'b1;
      ack_due_at_prev = (SeqBits'(ref_rel_b) != last_ack_b);
    end else begin
      if (h.ack_type != AckAck) begin
        fail("header with neither ACK nor NAK");
      end
      prev_b_nak = 1'b0;
      last_ack_b = h.ack_seq;
    end
    if (watch_b_first && !got_b_first && !h.resync && lsm[1] == LsmActive) begin
      got_b_first = 1'b1;
      b_first = h;
      $display("[%0d] first header of B after resync: type %0d seq %0d", cyc, h.ack_type,
               h.ack_seq);
    end
  endfunction

  // Put a whole flit from A on the forward channel
  function automatic void send_forward(input logic [FlitBits-1:0] data);
    lmg_header_t h;
    wire_t w;
    int index;
    h = flit_header(data);
    w.due = cyc + Delay;
    w.data = data;
    w.good = 1'b1;
    w.ext = -1;
    if (h.data) begin
      w.ext = ext_of_seq[h.seq];
      index = fwd_count.exists(w.ext) ? fwd_count[w.ext] : 0;
      fwd_count[w.ext] = index + 1;
      if (index > 0) begin
        resend_cycles[w.ext].push_back(cyc);
      end
      if (lose_n.exists(w.ext) && index < lose_n[w.ext]) begin
        w.good = 1'b0;
        lost_ext[w.ext] = 1'b1;
        $display("[%0d] lose flit %0d (seq %0d), transmission %0d", cyc, w.ext, h.seq, index);
      end
    end
    ab_q.push_back(w);
  endfunction

  // Put a whole flit from B on the reverse channel
  function automatic void send_reverse(input logic [FlitBits-1:0] data);
    lmg_header_t h;
    wire_t w;
    h = flit_header(data);
    w.due = cyc + Delay;
    w.data = data;
    w.good = 1'b1;
    w.ext = -1;
    if (lose_rev_nak && h.ack_type == AckNak && int'(h.ack_seq) == lose_rev_nak_seq) begin
      w.good = 1'b0;
      lose_rev_nak = 1'b0;
      rev_nak_lost++;
      $display("[%0d] lose the header with NAK %0d", cyc, h.ack_seq);
    end
    if (cyc < lose_rev_until) begin
      w.good = 1'b0;
      rev_lost++;
    end
    ba_q.push_back(w);
  endfunction

  // Header arriving at A, for the go-back-N reference
  function automatic void ref_header(input lmg_header_t h);
    int old_ack;
    int next;
    int s;
    next = next_ext % SeqSpace;
    if (h.ack_type == AckAck) begin
      old_ack = ref_ack;
      if (h.ack_seq != SeqBits'(ref_ack) && seq_dist(
              ref_ack, int'(h.ack_seq)
          ) <= seq_dist(
              ref_ack, next
          )) begin
        ref_ack = int'(h.ack_seq);
        for (int i = ref_nq.size() - 1; i >= 0; i--) begin
          if (seq_dist(old_ack, ref_nq[i]) < seq_dist(old_ack, ref_ack)) begin
            ref_nq.delete(i);
          end
        end
      end
    end else if (h.ack_type == AckNak) begin
      s = int'(h.ack_seq);
      naks_to_a[s] = 1;
      if (lsm[0] != LsmActive || ref_pass || seq_dist(ref_ack, s) >= seq_dist(ref_ack, next)) begin
        return;
      end
      ref_naks++;
      foreach (ref_nq[i]) begin
        if (ref_nq[i] == s) begin
          return;
        end
      end
      if (ref_nq.size() == NakQueueDepth) begin
        exp_gbn.push_back(cyc + 1);
        gbn_naks.push_back(ref_naks);
        ref_pass = 1'b1;
        ref_pass_start = cyc;
        ref_nq.delete();
        $display("[%0d] reference: NAK %0d finds %0d NAKs outstanding, go-back-N expected", cyc, s,
                 NakQueueDepth);
      end else begin
        ref_nq.push_back(s);
      end
    end
  endfunction

  // Drive the inputs of one cycle
  function automatic void drive();
    wire_t w;
    lmg_header_t h;
    bit rewind[2];
    cyc++;
    if (cyc > WatchdogCycles) begin
      fail("watchdog");
    end

    // Link state machines
    for (int e = 0; e < 2; e++) begin
      rewind[e] = 1'b0;
      reinit_now[e] = 1'b0;
      if (lsm[e] == LsmDown && cyc >= down_until[e]) begin
        lsm[e] = LsmResync;
        $display("[%0d] endpoint %s in resync", cyc, e == 0 ? "A" : "B");
        if (reinit_due[e]) begin
          reinit_due[e] = 1'b0;
          reinit_now[e] = 1'b1;
          begin_link(e);
        end
      end else if (lsm[e] == LsmResync && exit_pending[e]) begin
        lsm[e] = LsmActive;
        rewind[e] = 1'b1;
        exit_pending[e] = 1'b0;
        $display("[%0d] endpoint %s active, rewind", cyc, e == 0 ? "A" : "B");
      end
    end

    // Forward channel into B
    rx_flit_b = '0;
    rx_ctl_b  = '0;

    // Drop a flit that arrives while B trains or re-initializes
    if (ab_q.size() > 0 && ab_q[0].due == cyc && (lsm[1] == LsmDown || reinit_now[1])) begin
      void'(ab_q.pop_front());
      dropped[1]++;
    end

    if (ab_q.size() > 0 && ab_q[0].due <= cyc) begin
      w = ab_q.pop_front();
      if (w.due != cyc) begin
        fail("forward channel late");
      end
      h = flit_header(w.data);
      rx_flit_b = '{valid: 1'b1, good: w.good, data: w.data};
      rx_ctl_b = '{valid: w.good, header: h};
      if (w.good && new_link[1]) begin
        check_taken(1, h);
      end
      if (w.good && h.data) begin
        // Count good copies of a flit that B has taken before
        if (!arrive_b.exists(w.ext)) begin
          arrive_b[w.ext] = cyc;
        end else begin
          repeat_b++;
        end
        while (arrive_b.exists(
            ref_rel_b
        )) begin
          ref_rel_b++;
        end
        if (hold_b && w.ext == 0) begin
          hold_b = 1'b0;
          if (u_rx_b.u_reorder.nak_pending_q && u_rx_b.u_reorder.nak_seq_q == 0) begin
            cover_pending_cancel = 1'b1;
          end
          $display("[%0d] replay of flit 0 arrives, B sends its first header", cyc);
        end
      end
      if (w.good && lsm[1] == LsmResync) begin
        exit_pending[1] = 1'b1;
      end
    end

    // Reverse channel into A
    rx_flit_a = '0;
    rx_ctl_a  = '0;

    // Drop a flit that arrives while A trains or re-initializes
    if (ba_q.size() > 0 && ba_q[0].due == cyc && (lsm[0] == LsmDown || reinit_now[0])) begin
      void'(ba_q.pop_front());
      dropped[0]++;
    end

    if (ba_q.size() > 0 && ba_q[0].due <= cyc) begin
      w = ba_q.pop_front();
      if (w.due != cyc) begin
        fail("reverse channel late");
      end
      h = flit_header(w.data);
      rx_flit_a = '{valid: 1'b1, good: w.good, data: w.data};
      rx_ctl_a = '{valid: w.good, header: h};
      if (w.good) begin
        if (new_link[0]) begin
          check_taken(0, h);
        end
        limit_a[h.credit_vc] = int'(h.credit_limit);
        if (h.ack_type == AckNak) begin
          rev_nak_delivered++;
        end
        if (ref_on) begin
          ref_header(h);
        end else if (h.ack_type == AckNak) begin
          naks_to_a[int'(h.ack_seq)] = 1;
        end
        if (lsm[0] == LsmResync) begin
          exit_pending[0] = 1'b1;
        end
      end
    end

    link_a = link_of(0, rewind[0]);
    link_b = link_of(1, rewind[1]);

    // New flits at A
    if (!offering && src_budget > 0) begin
      offer.vc = (src_vc >= 0) ? src_vc : $urandom_range(0, NumVcs - 1);
      offer.granules = $urandom_range(src_min, src_max);
      offer.cut = (offer.granules > 1) && ($urandom_range(0, 9) == 0);
      if (credit_room(offer.vc) >= offer.granules) begin
        offer.id = msg_id;
        offering = 1'b1;
      end
    end
    new_flit_a = '0;
    if (offering) begin
      new_flit_a.valid = 1'b1;
      new_flit_a.seq   = SeqBits'(next_ext);
      new_flit_a.body  = make_body(offer);
    end
    new_flit_b = '0;
  endfunction

  // Sample the outputs of one cycle
  function automatic void sample ();
    int v;
    int granules;
    lmg_header_t h;

    // Event pulses
    cnt_a.flit_sent += int'(flit_sent_a);
    cnt_a.replay += int'(replay_a);
    cnt_a.go_back_n += int'(go_back_n_a);
    cnt_a.timer_expiry += int'(timer_expiry_a);
    cnt_a.nak_received += int'(nak_received_a);
    cnt_b.flit_received += int'(flit_received_b);
    cnt_b.duplicate += int'(duplicate_b);
    cnt_b.out_of_window += int'(out_of_window_b);
    cnt_b.nak_sent += int'(nak_sent_b);
    cnt_b.lost_message += int'(lost_message_b);
    cnt_a.flit_received += int'(flit_received_a);
    cnt_a.nak_sent += int'(nak_sent_a);
    cnt_b.replay += int'(replay_b);
    cnt_b.go_back_n += int'(go_back_n_b);
    cnt_b.timer_expiry += int'(timer_expiry_b);
    if (go_back_n_a) begin
      gbn_cycles.push_back(cyc);
      $display("[%0d] A starts go-back-N, ACK point %0d", cyc, ack_point_a);
      if (ref_on) begin
        if (exp_gbn.size() == 0 || exp_gbn[0] != cyc) begin
          fail("go-back-N the reference did not expect");
        end
        void'(exp_gbn.pop_front());
      end
    end
    if (ref_on && exp_gbn.size() > 0 && exp_gbn[0] < cyc) begin
      fail("expected go-back-N did not start");
    end
    if (timer_expiry_a) begin
      expiry_cycles.push_back(cyc);
      if (ack_point_a == 10'd1022 && naks_to_a.exists(1)) begin
        wrap_expiry_ok++;
      end
    end

    // Counterexample (a): an expiry while the third replay of the ACK point is chosen
    if (u_replay_a.replay_sel_d && u_replay_a.candidate_seq == ack_point_a &&
        u_replay_a.replay_count_q[ack_point_a[WindowBits-1:0]] == 2'(MaxReplays - 1) &&
        (u_replay_a.timer_expire || u_replay_a.timer_op)) begin
      cover_third_expiry = 1'b1;
    end

    // Flits leaving A
    if (tx_half_a.valid) begin
      if (lsm[0] == LsmDown) begin
        first_a_ok = 1'b0;
        h = lmg_header_t'(tx_half_a.data[HeaderBytes*8-1:0]);
        if (!tx_half_a.second && h.data) begin
          lost_ext[ext_of_seq[h.seq]] = 1'b1;
        end
      end else if (!tx_half_a.second) begin
        first_a = tx_half_a.data;
        first_a_ok = 1'b1;
      end else if (first_a_ok) begin
        first_a_ok = 1'b0;
        send_forward({tx_half_a.data, first_a});
      end
    end

    // Flits leaving B, headers checked on the first half
    if (tx_half_b.valid) begin
      if (lsm[1] == LsmDown) begin
        first_b_ok = 1'b0;
      end else if (!tx_half_b.second) begin
        first_b = tx_half_b.data;
        first_b_ok = 1'b1;
        h = lmg_header_t'(tx_half_b.data[HeaderBytes*8-1:0]);
        if (h.data) begin
          fail("B sent a data flit");
        end
        check_b_header(h, cyc - 1);
      end else if (first_b_ok) begin
        first_b_ok = 1'b0;
        send_reverse({tx_half_b.data, first_b});
      end
    end

    // Messages delivered by B, none by A
    if (m_axis_req_a.tvalid) begin
      fail("A delivered a message");
    end
    if (m_axis_req_b.tvalid) begin
      v = int'(m_axis_req_b.tuser[TuserVcLsb+:2]);
      granules = 0;
      for (int k = 0; k < BeatGranules; k++) begin
        if (m_axis_req_b.tkeep[k*GranuleBytes+:GranuleBytes] == '1) begin
          granules++;
        end
      end
      if (m_axis_req_b.tuser[TuserStart]) begin
        if (open_msg[v]) begin
          fail($sformatf("VC %0d: message %0d cut", v, cur_msg[v].id));
        end
        if (kept_q[v].size() > 0) begin
          cur_msg[v] = kept_q[v].pop_front();
        end else begin
          if (exp_q[v].size() == 0) begin
            fail($sformatf("VC %0d: message delivered that was never sent", v));
          end
          cur_msg[v] = exp_q[v].pop_front();
        end
        if (int'(m_axis_req_b.tdata[31:0]) != cur_msg[v].id) begin
          fail($sformatf(
               "VC %0d: message %0d delivered, %0d expected",
               v,
               m_axis_req_b.tdata[31:0],
               cur_msg[v].id
               ));
        end
        open_msg[v] = 1'b1;
        cur_pos[v]  = 0;
      end else if (!open_msg[v]) begin
        fail($sformatf("VC %0d: beat without a start", v));
      end
      for (int k = 0; k < granules; k++) begin
        if (m_axis_req_b.tdata[k*GranuleBits+:GranuleBits] != granule_value(
                cur_msg[v].id, cur_pos[v] + k
            )) begin
          fail($sformatf("VC %0d: message %0d granule %0d wrong", v, cur_msg[v].id, cur_pos[v] + k
               ));
        end
      end
      cur_pos[v] += granules;
      out_granules[v] += granules;
      if (new_link[1]) begin
        out_since_reinit[v] += granules;
      end
      if (m_axis_req_b.tlast) begin
        if (cur_pos[v] != cur_msg[v].granules || m_axis_req_b.tuser[TuserError] != cur_msg[v].cut)
        begin
          fail($sformatf(
               "VC %0d: message %0d ends after %0d granules, error %0d",
               v,
               cur_msg[v].id,
               cur_pos[v],
               m_axis_req_b.tuser[TuserError]
               ));
        end
        open_msg[v] = 1'b0;
        delivered++;
        if (cur_msg[v].cut) begin
          cut_delivered++;
          if (fwd_count.exists(cur_msg[v].ext) && fwd_count[cur_msg[v].ext] > 1) begin
            cut_replayed++;
          end
        end
      end
    end

    // New flit taken by A
    if (offering && new_ready_a) begin
      offering = 1'b0;
      ext_of_seq[next_ext%SeqSpace] = next_ext;
      fwd_count[next_ext] = 0;
      offer.ext = next_ext;
      exp_q[offer.vc].push_back(offer);
      sent_a[offer.vc] = (sent_a[offer.vc] + offer.granules) % CreditSpace;
      next_ext++;
      msg_id++;
      src_budget--;
      // A new flit may still go out in the slot in which the pass starts
      if (ref_pass && cyc > ref_pass_start) begin
        ref_pass = 1'b0;
      end
    end
  endfunction

  task automatic tick();
    @(negedge clk);
    drive();
    #1;
    sample ();
  endtask

  task automatic run(input int n);
    repeat (n) tick();
  endtask

  // Start every scenario from reset with both links active
  task automatic start(input string name, input int period);
    scenario = name;
    $display("[%0d] scenario %s", cyc, name);
    rst_n = 1'b0;
    ctrl = '0;
    ctrl.replay_period = 16'(period);
    ctrl.replay_limit = 8'd0;
    for (int v = 0; v < NumVcs; v++) begin
      ctrl.vc_weight[v] = 4'd1;
      limit_a[v] = Buffer;
      sent_a[v] = 0;
      exp_q[v].delete();
      open_msg[v] = 1'b0;
      kept_q[v].delete();
      kept_granules[v] = 0;
      out_granules[v] = 0;
      out_since_reinit[v] = 0;
    end
    vc_ready_a = '1;
    vc_ready_b = '1;
    lsm[0] = LsmActive;
    lsm[1] = LsmActive;
    for (int e = 0; e < 2; e++) begin
      exit_pending[e] = 1'b0;
      down_until[e] = 0;
      reinit_due[e] = 1'b0;
      reinit_now[e] = 1'b0;
      new_link[e] = 1'b0;
      reinit_cycle[e] = -1;
      dropped[e] = 0;
      taken_checked[e] = 0;
    end
    kept_messages = 0;
    lost_old = 0;
    first_new_msg = 0;
    hold_b = 1'b0;
    link_a = link_of(0, 1'b0);
    link_b = link_of(1, 1'b0);
    new_flit_a = '0;
    new_flit_b = '0;
    rx_flit_a = '0;
    rx_flit_b = '0;
    rx_ctl_a = '0;
    rx_ctl_b = '0;
    ab_q.delete();
    ba_q.delete();
    first_a_ok = 1'b0;
    first_b_ok = 1'b0;
    next_ext   = 0;
    src_budget = 0;
    src_vc     = -1;
    src_min    = 1;
    src_max    = MaxGranules;
    offering   = 1'b0;
    foreach (ext_of_seq[i]) ext_of_seq[i] = i;
    lose_n.delete();
    fwd_count.delete();
    lost_ext.delete();
    resend_cycles.delete();
    lose_rev_nak = 1'b0;
    rev_nak_lost = 0;
    lose_rev_until = 0;
    rev_lost = 0;
    rev_nak_delivered = 0;
    arrive_b.delete();
    ref_rel_b = 0;
    nak_b_count.delete();
    nak_b_log.delete();
    prev_b_nak = 1'b0;
    ack_due_at_prev = 1'b0;
    last_ack_b = '0;
    watch_b_first = 1'b0;
    got_b_first = 1'b0;
    b_resync_nak = 0;
    delivered = 0;
    ref_on = 1'b0;
    ref_ack = 0;
    ref_pass = 1'b0;
    ref_nq.delete();
    ref_naks = 0;
    exp_gbn.delete();
    gbn_naks.delete();
    naks_to_a.delete();
    cnt_a = '{default: 0};
    cnt_b = '{default: 0};
    gbn_cycles.delete();
    expiry_cycles.delete();
    cover_third_expiry = 1'b0;
    cover_pending_cancel = 1'b0;
    held_at_retrain = -1;
    repeat_b = 0;
    wrap_expiry_ok = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Retrain both endpoints: the wires are lost, then both resync
  function automatic void retrain();
    $display("[%0d] retrain, %0d flits on the wire lost", cyc, ab_q.size() + ba_q.size());
    foreach (ab_q[i]) begin
      if (ab_q[i].ext >= 0) begin
        lost_ext[ab_q[i].ext] = 1'b1;
      end
    end
    if (first_a_ok && flit_header({{HalfBits{1'b0}}, first_a}).data) begin
      lost_ext[ext_of_seq[flit_header({{HalfBits{1'b0}}, first_a}).seq]] = 1'b1;
    end
    ab_q.delete();
    ba_q.delete();
    first_a_ok = 1'b0;
    first_b_ok = 1'b0;
    lsm[0] = LsmDown;
    lsm[1] = LsmDown;
    exit_pending[0] = 1'b0;
    exit_pending[1] = 1'b0;
    down_until[0] = cyc + DownCycles;
    down_until[1] = cyc + DownCycles;
  endfunction

  // Reset the core of one tile, so that both ends train again and the first re-initializes skew
  // cycles before the other
  function automatic void reinit_link(input int first, input int skew);
    retrain();
    down_until[1-first] += skew;
    reinit_due[0] = 1'b1;
    reinit_due[1] = 1'b1;

    // Keep the messages whose flit reached B, since they wait complete in its buffer
    for (int v = 0; v < NumVcs; v++) begin
      foreach (exp_q[v][i]) begin
        if (arrive_b.exists(exp_q[v][i].ext)) begin
          kept_q[v].push_back(exp_q[v][i]);
          kept_granules[v] += exp_q[v][i].granules;
          kept_messages++;
        end else begin
          lost_old++;
        end
      end
      exp_q[v].delete();
    end
    $display("[%0d] core reset, %s re-initializes %0d cycles before %s, %0d kept, %0d lost", cyc,
             end_name(first), skew, end_name(1 - first), kept_messages, lost_old);
  endfunction

  function automatic bit drained();
    bit empty;
    empty = (src_budget == 0) && !offering && (ack_point_a == SeqBits'(next_ext)) &&
            lsm[0] == LsmActive && lsm[1] == LsmActive;
    for (int v = 0; v < NumVcs; v++) begin
      empty &= (exp_q[v].size() == 0) && (kept_q[v].size() == 0) && !open_msg[v];
    end
    return empty;
  endfunction

  // A waits for credit on the fill VC, and B has every flit it sent
  function automatic bit fill_stalled();
    return !offering && credit_room(FillVc) < src_min && ack_point_a == SeqBits'(next_ext);
  endfunction

  task automatic wait_drained(input int limit);
    int t0;
    t0 = cyc;
    while (!drained()) begin
      if (cyc - t0 > limit) begin
        fail($sformatf(
             "not drained after %0d cycles: ACK point %0d, next %0d, release %0d",
             limit,
             ack_point_a,
             next_ext % SeqSpace,
             release_b
             ));
      end
      tick();
    end
    run(3 * Delay + 10);
  endtask

  function automatic void expect_eq(input string what, input int got, input int want);
    if (got != want) begin
      fail($sformatf("%s is %0d, expected %0d", what, got, want));
    end
    $display("[%0d]   %s = %0d", cyc, what, got);
  endfunction

  function automatic void expect_ge(input string what, input int got, input int want);
    if (got < want) begin
      fail($sformatf("%s is %0d, expected at least %0d", what, got, want));
    end
    $display("[%0d]   %s = %0d", cyc, what, got);
  endfunction

  function automatic void common_checks();
    expect_eq("out_of_window at B", cnt_b.out_of_window, 0);
    expect_eq("lost_message at B", cnt_b.lost_message, 0);
    expect_eq("messages delivered", delivered, msg_id - first_msg);
    expect_eq("NAK headers of B", nak_b_log.size(), cnt_b.nak_sent);
    expect_eq("NAKs received by A", cnt_a.nak_received, rev_nak_delivered);
    $display("[%0d] scenario %s passed", cyc, scenario);
  endfunction


  // Counterexample (a): expiry in the slot that picks the third replay
  task automatic scenario_third_replay();
    int resends;
    int gbn_at;
    start("timer expiry at the third replay", 200);
    first_msg  = msg_id;
    src_budget = 5;
    wait_drained(2000);
    ctrl.replay_period = 16'd1;
    lose_n[5] = 3;
    src_budget = 1;
    wait_drained(4000);
    if (gbn_cycles.size() == 0) begin
      fail("no go-back-N after the third replay");
    end
    gbn_at  = gbn_cycles[0];
    resends = 0;
    foreach (resend_cycles[5][i]) begin
      if (resend_cycles[5][i] < gbn_at) begin
        resends++;
      end
    end
    expect_eq("resends of flit 5 before go-back-N", resends, MaxReplays);
    expect_eq("expiry while the third replay is chosen (cover)", int'(cover_third_expiry), 1);
    expect_ge("timer expiries at A", cnt_a.timer_expiry, 3);
    common_checks();
  endtask

  // Counterexample (b): the timer replay arrives as the frontier would NAK it
  task automatic scenario_frontier_arrival();
    start("frontier meets an arriving flit", 80);
    first_msg = msg_id;
    hold_b = 1'b1;
    lose_n[0] = 1;
    src_budget = 1;
    wait_drained(2000);
    expect_eq("NAK pending for 0 when its replay arrived (cover)", int'(cover_pending_cancel), 1);
    expect_eq("NAKs sent by B", cnt_b.nak_sent, 0);
    expect_eq("NAK headers of B", nak_b_log.size(), 0);
    expect_eq("NAKs received by A", cnt_a.nak_received, 0);
    expect_eq("replays by A", cnt_a.replay, 1);
    expect_eq("duplicates at B", cnt_b.duplicate, 0);
    common_checks();
  endtask

  // Counterexample (c): retrain right after a NAK while an ACK is due
  task automatic scenario_nak_retrain();
    int t0;
    start("retrain after a NAK", 400);
    first_msg = msg_id;
    lose_n[1] = 1;
    src_budget = 4;
    t0 = cyc;
    while (nak_b_log.size() == 0) begin
      if (cyc - t0 > 3000) fail("no NAK for flit 1");
      tick();
    end
    tick();
    retrain();
    watch_b_first = 1'b1;
    wait_drained(3000);
    expect_eq("NAK of B for flit 1", nak_b_count.exists(1) ? nak_b_count[1] : 0, 1);
    expect_eq("first header of B after resync is an ACK",
              int'(got_b_first && b_first.ack_type == AckAck), 1);
    expect_eq("ACK carried by that header", int'(b_first.ack_seq), 1);
    expect_eq("go-back-N counted at A (rewind not counted)", cnt_a.go_back_n, 0);
    common_checks();
  endtask

  // Replay lost again while a second NAK across the wrap is outstanding
  task automatic scenario_wrap();
    start("replay lost again across the wrap", 200);
    first_msg = msg_id;
    lose_n[1022] = 2;
    lose_n[1025] = 1;
    src_budget = 1040;
    wait_drained(8000);
    expect_eq("NAKs sent by B", cnt_b.nak_sent, 2);
    expect_eq("NAK of 1022", nak_b_count.exists(1022) ? nak_b_count[1022] : 0, 1);
    expect_eq("NAK of 1 (flit 1025)", nak_b_count.exists(1025) ? nak_b_count[1025] : 0, 1);
    expect_eq("resends of 1022", resend_cycles[1022].size(), 2);
    expect_eq("resends of 1025", resend_cycles[1025].size(), 1);
    expect_eq("go-back-N at A", cnt_a.go_back_n, 0);
    expect_eq("timer expiries at A", cnt_a.timer_expiry, 1);
    expect_eq("expiry on 1022 with NAK 1 outstanding (cover)", wrap_expiry_ok, 1);
    common_checks();
  endtask

  // Lost NAK and lost ACKs, recovered by the timer
  task automatic scenario_lost_headers();
    int t0;
    start("lost NAK and lost ACKs", 120);
    first_msg = msg_id;
    lose_n[5] = 1;
    lose_rev_nak = 1'b1;
    lose_rev_nak_seq = 5;
    src_budget = 10;
    wait_drained(3000);
    expect_eq("headers with a NAK lost", rev_nak_lost, 1);
    expect_eq("NAKs sent by B", cnt_b.nak_sent, 1);
    expect_eq("NAKs received by A", cnt_a.nak_received, 0);
    expect_eq("timer expiries at A", cnt_a.timer_expiry, 1);
    expect_eq("replays by A", cnt_a.replay, 1);
    expect_eq("go-back-N at A", cnt_a.go_back_n, 0);
    common_checks();

    // Every header back to A lost for 300 cycles
    scenario = "lost ACKs";
    cnt_a = '{default: 0};
    cnt_b = '{default: 0};
    t0 = cyc;
    lose_rev_until = cyc + 300;
    src_budget = 10;
    wait_drained(3000);
    expect_ge("timer expiries at A", cnt_a.timer_expiry, 1);
    expect_eq("replays by A, one per expiry", cnt_a.replay, cnt_a.timer_expiry);
    expect_eq("duplicates at B, one per replay", cnt_b.duplicate, cnt_a.replay);
    expect_eq("go-back-N at A", cnt_a.go_back_n, 0);
    expect_eq("NAKs sent by B", cnt_b.nak_sent, 0);
    expect_eq("out_of_window at B", cnt_b.out_of_window, 0);
    expect_eq("messages delivered", delivered, msg_id - first_msg);
    $display("[%0d] scenario %s passed (%0d headers lost)", cyc, scenario, rev_lost);
  endtask

  // Retrain in mid-replay with half the reorder RAM held
  task automatic scenario_retrain_half_full();
    int t0;
    start("retrain in mid-replay, reorder RAM half full", 3000);
    first_msg = msg_id;
    lose_n[10] = 2;
    src_budget = 300;
    t0 = cyc;
    while ($countones(
        u_rx_b.u_reorder.held_q
    ) + int'(u_rx_b.u_reorder.store) < WindowFlits / 2) begin
      if (cyc - t0 > 5000) fail("reorder RAM never half full");
      tick();
    end
    if (fwd_count[10] < 2) begin
      fail("replay of flit 10 not sent before the retrain");
    end
    retrain();
    run(2);
    held_at_retrain = $countones(u_rx_b.u_reorder.held_q);
    expect_eq("flits held in the reorder RAM at the retrain", held_at_retrain, WindowFlits / 2);
    wait_drained(6000);
    expect_eq("NAK of flit 10", nak_b_count.exists(10) ? nak_b_count[10] : 0, 1);
    expect_ge("NAKs sent by B (10 and holes that the resync null flit reveals)", cnt_b.nak_sent, 1);
    expect_eq("go-back-N counted at A (rewind not counted)", cnt_a.go_back_n, 0);
    expect_eq("timer expiries at A", cnt_a.timer_expiry, 0);
    expect_ge("copies of flits that B had taken (rewind pass over the held flits)", repeat_b, 1);
    expect_eq("duplicates at B, one per copy of a flit taken before", cnt_b.duplicate, repeat_b);
    expect_eq("transmissions of flit 10", fwd_count[10], 3);
    common_checks();
  endtask

  // Bursts of lost flits: NAKs, then go-back-N on the ninth outstanding NAK
  task automatic scenario_burst(input int first, input int length);
    int naked;
    start($sformatf("burst of %0d lost flits", length), 3000);
    first_msg = msg_id;
    ref_on = 1'b1;
    for (int i = 0; i < length; i++) begin
      lose_n[first+i] = 1;
    end
    src_budget = first + length + 80;
    wait_drained(8000);
    if (exp_gbn.size() != 0) begin
      fail("expected go-back-N never started");
    end
    expect_eq("go-back-N at A", cnt_a.go_back_n, 1);
    expect_eq("distinct NAKs at A when go-back-N started", gbn_naks[0], NakQueueDepth + 1);
    naked = 0;
    for (int i = 0; i < length; i++) begin
      if (nak_b_count.exists(first + i)) begin
        naked++;
      end else if (i < NakQueueDepth + 1 || length <= 12) begin
        fail($sformatf("hole %0d never NAKed", first + i));
      end
    end
    for (int i = 1; i < nak_b_log.size(); i++) begin
      if (nak_b_log[i] <= nak_b_log[i-1]) begin
        fail("holes not NAKed in sequence order");
      end
    end
    expect_ge("holes NAKed once", naked, NakQueueDepth + 1);
    expect_eq("timer expiries at A", cnt_a.timer_expiry, 0);
    common_checks();
  endtask

  // Core reset with B's buffers well filled, one end re-initializing skew cycles before the other
  task automatic scenario_reinit_skew(input int first, input int skew);
    int t0;
    int base;
    int least;
    int moved;
    string early;
    string late;
    early = end_name(first);
    late  = end_name(1 - first);
    start($sformatf("%s re-initializes %0d cycles before %s", early, skew, late), 3000);
    first_msg = msg_id;
    src_min = NumSlots;
    src_max = NumSlots;

    // Stream until B has freed a quarter of a buffer on every VC
    src_budget = NumVcs * Buffer / src_min;
    t0 = cyc;
    do begin
      if (cyc - t0 > 2 * Buffer) fail("B freed too few granules");
      tick();
      least = out_granules[0];
      for (int v = 1; v < NumVcs; v++) begin
        least = (out_granules[v] < least) ? out_granules[v] : least;
      end
    end while (least < Buffer / 4);

    // Stall delivery at B and fill the buffer of one VC
    vc_ready_b = '0;
    src_vc = FillVc;
    src_budget = FillMessages;
    t0 = cyc;
    while (src_budget > 0) begin
      if (cyc - t0 > 4 * FillMessages) fail("fill of VC 2 stalled");
      tick();
    end

    // Reset a core with traffic on every VC in flight
    src_vc = -1;
    src_min = 1;
    src_budget = 40;
    run(2 * Delay);
    base = delivered;
    reinit_link(first, skew);
    t0 = cyc;
    while (!(new_link[0] && new_link[1])) begin
      if (cyc - t0 > DownCycles + skew + 4) fail("no re-initialization");
      tick();
    end

    // Check that the state before the re-initialization was the one aimed at
    expect_eq("cycles between the two re-initializations",
              reinit_cycle[1-first] - reinit_cycle[first], skew);
    expect_ge("granules held by B on VC 2 at its re-initialization", held_at_reinit[FillVc],
              Buffer / 2 + 1);
    for (int v = 0; v < NumVcs; v++) begin
      moved = (limit_at_reinit[v] - Buffer + CreditSpace) % CreditSpace;
      expect_ge($sformatf("granules freed by B on VC %0d before it", v), moved, Buffer / 4);
      expect_eq($sformatf("granules held by B on VC %0d, against complete messages received", v),
                held_at_reinit[v], kept_granules[v]);
    end
    expect_ge("messages of the old link lost", lost_old, 1);

    // Wait for both ends to take each other's flits
    t0 = cyc;
    while (!(lsm[0] == LsmActive && lsm[1] == LsmActive)) begin
      if (cyc - t0 > 4 * Delay) fail("link not active after the re-initialization");
      tick();
    end
    if (skew > Delay + 3) begin
      expect_ge($sformatf("flits of %s dropped while %s trained", early, late), dropped[1-first],
                1);
    end else begin
      expect_eq($sformatf("flits of %s dropped while %s trained", early, late), dropped[1-first],
                0);
    end

    // Fill VC 2 through the new limits while B still stalls
    run(2 * Delay);
    src_vc = FillVc;
    src_budget += Buffer / src_min;
    t0 = cyc;
    while (!fill_stalled()) begin
      if (cyc - t0 > 2 * Buffer) fail("VC 2 never ran out of credit");
      if (src_budget == 0) fail("refill of VC 2 ran out of messages before credit");
      tick();
    end
    run(8);
    expect_eq("granules held by B on VC 2 with its credit used up", int'(held_b[FillVc]), Buffer);

    // Release B and let every VC drain
    vc_ready_b = '1;
    src_budget = 0;
    wait_drained(6000);

    // Check the traffic and credits of the new link
    expect_ge("headers A took on the new link", taken_checked[0], 1);
    expect_ge("headers B took on the new link", taken_checked[1], 1);
    expect_ge("messages sent on the new link", msg_id - first_new_msg, 1);
    expect_eq("messages delivered after the core reset", delivered - base,
              kept_messages + msg_id - first_new_msg);
    expect_eq("lost_message at B", cnt_b.lost_message, 0);
    expect_eq("out_of_window at B", cnt_b.out_of_window, 0);
    expect_eq("duplicates at B", cnt_b.duplicate, 0);
    expect_eq("NAKs sent by B", cnt_b.nak_sent, 0);
    expect_eq("go-back-N at A", cnt_a.go_back_n, 0);
    expect_eq("timer expiries at A", cnt_a.timer_expiry, 0);
    for (int v = 0; v < NumVcs; v++) begin
      expect_eq($sformatf("credit of VC %0d at A once idle", v), credit_room(v), Buffer);
    end
    $display("[%0d] scenario %s passed", cyc, scenario);
  endtask

  initial begin
    $display("tb_protocol: channel delay %0d cycles each way", Delay);
    msg_id = 0;
    scenario_third_replay();
    scenario_frontier_arrival();
    scenario_nak_retrain();
    scenario_wrap();
    scenario_lost_headers();
    scenario_retrain_half_full();
    scenario_burst(100, 12);
    scenario_burst(100, 40);
    scenario_reinit_skew(1, 4);
    scenario_reinit_skew(1, 43);
    scenario_reinit_skew(0, 4);
    scenario_reinit_skew(0, 43);
    $display("tb_protocol: %0d cut messages delivered with the error bit, %0d of them from a replayed flit",
             cut_delivered, cut_replayed);
    if (cut_replayed == 0) begin
      $fatal(1, "tb_protocol: no cut mark arrived in a replayed flit");
    end
    $display("PASS tb_protocol");
    $finish;
  end

  initial begin
    m_axis_rsp_a = '{tready: 1'b1};
    m_axis_rsp_b = '{tready: 1'b1};
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
