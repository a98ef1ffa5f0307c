// Messages of 32 granules and more at s_axis

  // Send messages back to back on one port of tile A, then check what arrived and the counters
  task automatic tlast32_send(string what, int p, lmg_msg msgs[$], int framing_delta, int overlength_delta);
    logic [31:0] framing_before;
    logic [31:0] overlength_before;
    logic [31:0] framing;
    logic [31:0] overlength;
    int framing_model;
    int overlength_model;
    read_counter(TileA, p, CntFramingError, framing_before);
    read_counter(TileA, p, CntOverlength, overlength_before);
    framing_model = 0;
    overlength_model = 0;
    foreach (msgs[i]) begin
      framing_model += msgs[i].framing_count();
      overlength_model += msgs[i].overlength_count();
      src[TileA][p].queue_message(msgs[i]);
    end
    wait_drain(20000);

    // Every message arrived, cut ones with the error bit
    foreach (msgs[i]) begin
      if (!msgs[i].delivered) lmg_tb_log::fail($sformatf("axis_tlast32: %s: %s not delivered", what, msgs[i].describe()));
      if (msgs[i].delivered_error != msgs[i].is_cut()) begin
        lmg_tb_log::fail($sformatf("axis_tlast32: %s: %s delivered with error bit %0d", what, msgs[i].describe(),
                                   msgs[i].delivered_error));
      end
    end

    // Count against the model and against the case
    read_counter(TileA, p, CntFramingError, framing);
    read_counter(TileA, p, CntOverlength, overlength);
    lmg_tb_log::info($sformatf("axis_tlast32: %s: framing_error +%0d overlength +%0d (model +%0d and +%0d)", what,
                               framing - framing_before, overlength - overlength_before, framing_model,
                               overlength_model));
    if (framing_model != framing_delta || overlength_model != overlength_delta) begin
      lmg_tb_log::fail($sformatf("axis_tlast32: %s: model predicts +%0d and +%0d, the case +%0d and +%0d", what,
                                 framing_model, overlength_model, framing_delta, overlength_delta));
    end
    if (framing - framing_before != 32'(framing_delta)) begin
      lmg_tb_log::fail($sformatf("axis_tlast32: %s: framing_error rose by %0d, expected %0d", what,
                                 framing - framing_before, framing_delta));
    end
    if (overlength - overlength_before != 32'(overlength_delta)) begin
      lmg_tb_log::fail($sformatf("axis_tlast32: %s: overlength rose by %0d, expected %0d", what,
                                 overlength - overlength_before, overlength_delta));
    end
  endtask

  // A message cut at its 32nd granule: marked on the wire after exactly 32 granules
  function automatic void tlast32_expect_cut(string what, lmg_msg m);
    if (!m.marked) lmg_tb_log::fail($sformatf("axis_tlast32: %s: %s carried no cut mark", what, m.describe()));
    if (m.wire_seq.size() != MaxMsgGranules) begin
      lmg_tb_log::fail($sformatf("axis_tlast32: %s: %s sent %0d granules on the wire", what, m.describe(),
                                 m.wire_seq.size()));
    end
    if (!m.delivered_error) lmg_tb_log::fail($sformatf("axis_tlast32: %s: %s delivered without the error bit", what, m.describe()));
  endfunction

  // The last beat of the message is split between two flits, with the start in a second half
  function automatic bit tlast32_crosses(lmg_msg m);
    if (m.wire_seq.size() != MaxMsgGranules || m.wire_start_slot < NumSlots / 2) return 1'b0;
    return m.wire_seq[MaxMsgGranules-1] != m.wire_seq[MaxMsgGranules-BeatGranules];
  endfunction

  task automatic test_axis_tlast32();
    int cut_messages;
    int crossed;
    int data_slots;
    data_slots = TbCfg.EnableSec ? NumSlots - 1 : NumSlots;
    set_channels(16, 0, 1'b0);
    bring_up(1'b0);

    // Tie every cut mark on the wire to its message and time the delivery against it
    sb.track_wire = 1'b1;
    sb.cut_check = 1'b1;
    sb.cut_idle_limit = 22;
    foreach (chan[t, p]) chan[t][p].cut_watch = 1'b1;
    cut_messages = 0;
    crossed = 0;

    // Every VC on a port of its own, all ports in link mode
    for (int v = 0; v < NumVcs; v++) begin
      int p;
      string what;
      lmg_msg m;
      lmg_msg next;
      lmg_msg batch[$];
      p = v;

      // Exactly 32 granules with TLAST
      what = $sformatf("VC %0d 32 with TLAST", v);
      m = src[TileA][p].data_message(lmg_vc_e'(v), MaxMsgGranules);
      batch.delete();
      batch.push_back(m);
      tlast32_send(what, p, batch, 0, 0);
      if (m.marked || m.delivered_error || m.wire_seq.size() != MaxMsgGranules) begin
        lmg_tb_log::fail($sformatf("axis_tlast32: %s: marked %0d, error %0d, %0d granules on the wire", what,
                                   m.marked, m.delivered_error, m.wire_seq.size()));
      end

      // 32 granules without TLAST, then the start beat of the next message
      what = $sformatf("VC %0d 32 then start", v);
      m = src[TileA][p].data_message(lmg_vc_e'(v), 40);
      m.cut_beats = MaxMsgGranules / BeatGranules;
      next = src[TileA][p].data_message(lmg_vc_e'(v), 5);
      batch.delete();
      batch.push_back(m);
      batch.push_back(next);
      tlast32_send(what, p, batch, 1, 0);
      tlast32_expect_cut(what, m);
      cut_messages++;
      if (next.delivered_error || next.accept_cycle <= m.accept_cycle) begin
        lmg_tb_log::fail($sformatf("axis_tlast32: %s: next message error %0d, taken at %0d after %0d", what,
                                   next.delivered_error, next.accept_cycle, m.accept_cycle));
      end

      // 32 granules without TLAST, then two beats up to TLAST
      what = $sformatf("VC %0d 32 then tail", v);
      m = src[TileA][p].data_message(lmg_vc_e'(v), MaxMsgGranules + 2 * BeatGranules);
      batch.delete();
      batch.push_back(m);
      tlast32_send(what, p, batch, 0, 1);
      tlast32_expect_cut(what, m);
      cut_messages++;

      // The same two cuts starting late in a flit, so that the beat with the 32nd granule is
      // split between two flits. The packer decides the slot, so the granules sent ahead are
      // moved until the monitor sees the start there. Past the first flit of a burst the
      // packer fills flits whole, so the messages ahead are long.
      for (int tail = 0; tail < 2; tail++) begin
        int ahead;
        bit done;
        string kind;
        kind = tail != 0 ? "tail" : "start";
        ahead = 34;
        done = 1'b0;
        for (int attempt = 0; attempt < 12 && !done; attempt++) begin
          string note;
          what = $sformatf("VC %0d 32 then %s, crossing, %0d ahead", v, kind, ahead);
          batch.delete();
          for (int left = ahead; left > 0; left -= MaxMsgGranules) begin
            batch.push_back(src[TileA][p].data_message(lmg_vc_e'(v), left > MaxMsgGranules ? MaxMsgGranules : left));
          end
          if (tail != 0) begin
            m = src[TileA][p].data_message(lmg_vc_e'(v), MaxMsgGranules + 2 * BeatGranules);
            batch.push_back(m);
            tlast32_send(what, p, batch, 0, 1);
          end else begin
            m = src[TileA][p].data_message(lmg_vc_e'(v), 40);
            m.cut_beats = MaxMsgGranules / BeatGranules;
            next = src[TileA][p].data_message(lmg_vc_e'(v), 3);
            batch.push_back(m);
            batch.push_back(next);
            tlast32_send(what, p, batch, 1, 0);
          end
          tlast32_expect_cut(what, m);
          cut_messages++;
          done = tlast32_crosses(m);
          note = done ? ", crossing" : "";
          lmg_tb_log::info($sformatf("axis_tlast32: %s: start slot %0d, granules 25 and 32 in seq %0d and %0d, mark lag %0d%s",
                                     what, m.wire_start_slot, m.wire_seq[MaxMsgGranules-BeatGranules],
                                     m.wire_seq[MaxMsgGranules-1], m.mark_lag, note));

          // Aim the next start at the second slot from the end
          if (!done) begin
            int shift;
            shift = (data_slots - 2 - m.wire_start_slot + data_slots) % data_slots;
            ahead += shift == 0 ? 1 : shift;
            if (ahead > 3 * MaxMsgGranules) ahead -= 2 * data_slots;
          end
        end
        if (!done) lmg_tb_log::fail($sformatf("axis_tlast32: VC %0d: no %s cut crossed a flit boundary", v, kind));
        crossed++;
      end
    end

    // Every cut was marked and timed, and the totals match the model
    lmg_tb_log::info($sformatf("axis_tlast32: %0d messages cut at 32 granules, %0d crossing a flit boundary, %0d timed against their mark",
                               cut_messages, crossed, sb.cut_checked));
    if (sb.cut_checked != longint'(cut_messages)) begin
      lmg_tb_log::fail($sformatf("axis_tlast32: %0d cuts timed, %0d cut", sb.cut_checked, cut_messages));
    end
    for (int p = 0; p < NumPorts; p++) begin
      logic [31:0] value;
      if (chan[TileA][p].unmarked_cuts != 0) lmg_tb_log::fail($sformatf("axis_tlast32: port %0d: cut followed without a mark", p));
      read_counter(TileA, p, CntFramingError, value);
      if (value != 32'(src[TileA][p].framing_predicted)) begin
        lmg_tb_log::fail($sformatf("axis_tlast32: port %0d framing_error %0d, model %0d", p, value, src[TileA][p].framing_predicted));
      end
      read_counter(TileA, p, CntOverlength, value);
      if (value != 32'(src[TileA][p].overlength_predicted)) begin
        lmg_tb_log::fail($sformatf("axis_tlast32: port %0d overlength %0d, model %0d", p, value, src[TileA][p].overlength_predicted));
      end
    end
    finish_test();
  endtask
