// Gate-level test of the receive unpacker

`timescale 1ns / 1ps

module tb_gate_rx_unpack;

  localparam string TestName = "tb_gate_rx_unpack";

  // Widths and fields of the port structs, low bit first
  localparam int NumSlots = 14;
  localparam int HalfSlots = 7;
  localparam int NumVcs = 4;
  localparam int GranuleBits = 128;
  localparam int PosBits = 4;
  localparam int DoneBits = 4;
  localparam int DescLsb = NumSlots * GranuleBits;
  localparam int CutLsb = DescLsb + 5 * NumSlots;
  localparam int BodyWidth = CutLsb + 4;
  localparam int GranuleWidth = GranuleBits + 5;

  // Test settings
  localparam int ResetCycles = 4;
  localparam int NumFlits = 5;

  logic                                  clk;
  logic                                  rst_n;
  logic                                  flush;
  logic                                  engine_mode;
  logic                                  in_valid;
  logic [BodyWidth-1:0]                  in_body;
  logic [NumSlots*GranuleBits-1:0]       out_data;
  logic [NumVcs*NumSlots-1:0]            out_keep;
  logic [NumSlots*PosBits-1:0]           out_pos;
  logic [NumSlots-1:0]                   out_last;
  logic [NumSlots-1:0]                   out_error;
  logic [NumVcs*PosBits-1:0]             out_count;
  logic [NumVcs-1:0]                     out_fix_prev;
  logic [NumVcs*PosBits-1:0]             out_drop;
  logic [NumVcs*DoneBits-1:0]            out_done;
  logic [NumVcs-1:0]                     out_tail_valid;
  logic [NumVcs*PosBits-1:0]             out_tail_pos;
  logic [HalfSlots*GranuleWidth-1:0]     red_granules;

  lmg_rx_unpack dut (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .engine_mode(engine_mode),
      .in_valid(in_valid),
      .in_body(in_body),
      .out_data(out_data),
      .out_keep(out_keep),
      .out_pos(out_pos),
      .out_last(out_last),
      .out_error(out_error),
      .out_count(out_count),
      .out_fix_prev(out_fix_prev),
      .out_drop(out_drop),
      .out_done(out_done),
      .out_tail_valid(out_tail_valid),
      .out_tail_pos(out_tail_pos),
      .red_granules(red_granules)
  );

  `include "gate_known.svh"

  // Valid bits of the reduction granules
  logic [HalfSlots-1:0] red_valid;
  for (genvar i = 0; i < HalfSlots; i++) begin : g_red_valid
    assign red_valid[i] = red_granules[i*GranuleWidth+GranuleWidth-1];
  end

  // Check the control outputs every cycle from the first reset edge on
  logic checking = 1'b0;

  always @(negedge clk) begin
    if (checking) begin
      check_known(0, "out_keep", $isunknown(out_keep), cycle);
      check_known(1, "out_pos", $isunknown(out_pos), cycle);
      check_known(2, "out_last", $isunknown(out_last), cycle);
      check_known(3, "out_error", $isunknown(out_error), cycle);
      check_known(4, "out_count", $isunknown(out_count), cycle);
      check_known(5, "out_fix_prev", $isunknown(out_fix_prev), cycle);
      check_known(6, "out_drop", $isunknown(out_drop), cycle);
      check_known(7, "out_done", $isunknown(out_done), cycle);
      check_known(8, "out_tail_valid", $isunknown(out_tail_valid), cycle);
      check_known(9, "out_tail_pos", $isunknown(out_tail_pos), cycle);
      check_known(10, "red_granules.valid", $isunknown(red_valid), cycle);
    end
  end

  // Expected framing of one flit, one cycle after it
  logic [NumVcs*NumSlots-1:0]      want_keep;
  logic [NumSlots-1:0]             want_last;
  logic [NumSlots-1:0]             want_error;
  logic [NumVcs*PosBits-1:0]       want_drop;
  logic [NumVcs*DoneBits-1:0]      want_done;
  logic [NumVcs*PosBits-1:0]       want_tail;
  logic [NumSlots*GranuleBits-1:0] slot_data;
  integer compared = 0;
  integer red_compared = 0;

  // Clear the flit and the expected framing
  task automatic clear_flit();
    in_body = '0;
    want_keep = '0;
    want_last = '0;
    want_error = '0;
    want_drop = '0;
    want_done = '0;
    want_tail = '0;
    for (int i = 0; i < NumSlots; i++) begin
      slot_data[i*GranuleBits+:GranuleBits] = {$urandom, $urandom, $urandom, $urandom};
      in_body[i*GranuleBits+:GranuleBits] = slot_data[i*GranuleBits+:GranuleBits];
    end
  endtask

  // Put one granule in a slot
  task automatic put(input int slot, input int vc, input logic som, input logic eom);
    in_body[DescLsb+5*slot+:5] = {eom, som, 2'(vc), 1'b1};
  endtask

  // Expect the kept slots of one VC, its closed messages and its tail place
  task automatic expect_vc(input int vc, input logic [NumSlots-1:0] keep, input int done,
                           input int tail);
    want_keep[vc*NumSlots+:NumSlots] = keep;
    want_done[vc*DoneBits+:DoneBits] = DoneBits'(done);
    want_tail[vc*PosBits+:PosBits] = PosBits'(tail);
  endtask

  // Compare the outputs with the expected framing
  task automatic compare(input int flit);
    logic [NumVcs*PosBits-1:0] count;
    logic [NumSlots*PosBits-1:0] position;

    count = '0;
    position = '0;
    for (int v = 0; v < NumVcs; v++) begin
      for (int i = 0; i < NumSlots; i++) begin
        if (want_keep[v*NumSlots+i]) begin
          position[i*PosBits+:PosBits] = count[v*PosBits+:PosBits];
          count[v*PosBits+:PosBits] = count[v*PosBits+:PosBits] + 1'b1;
        end
      end
    end
    if (out_keep !== want_keep) fail($sformatf("flit %0d keep %h, expected %h", flit, out_keep, want_keep));
    if (out_pos !== position) fail($sformatf("flit %0d places %h, expected %h", flit, out_pos, position));
    if (out_last !== want_last) fail($sformatf("flit %0d last %b, expected %b", flit, out_last, want_last));
    if (out_error !== want_error)
      fail($sformatf("flit %0d error %b, expected %b", flit, out_error, want_error));
    if (out_count !== count) fail($sformatf("flit %0d counts %h, expected %h", flit, out_count, count));
    if (out_drop !== want_drop) fail($sformatf("flit %0d drops %h, expected %h", flit, out_drop, want_drop));
    if (out_done !== want_done) fail($sformatf("flit %0d done %h, expected %h", flit, out_done, want_done));
    for (int v = 0; v < NumVcs; v++) begin
      if (out_tail_valid[v] !== (want_done[v*DoneBits+:DoneBits] != 0))
        fail($sformatf("flit %0d VC %0d tail valid %b", flit, v, out_tail_valid[v]));
      if (want_done[v*DoneBits+:DoneBits] != 0 &&
          out_tail_pos[v*PosBits+:PosBits] !== want_tail[v*PosBits+:PosBits])
        fail($sformatf("flit %0d VC %0d tail at %0d, expected %0d", flit, v,
                       out_tail_pos[v*PosBits+:PosBits], want_tail[v*PosBits+:PosBits]));
    end
    if (out_fix_prev !== '0) fail($sformatf("flit %0d fix_prev %b", flit, out_fix_prev));
    if (out_data !== slot_data) fail($sformatf("flit %0d data differs", flit));
    compared = compared + 1;
  endtask

  // Send the flit for one cycle and compare the framing in the next
  task automatic send(input int flit, input logic engine);
    engine_mode = engine;
    in_valid = 1'b1;
    @(posedge clk);
    #1 in_valid = 1'b0;
    @(negedge clk);
    compare(flit);
  endtask

  // Compare one half of the reduction granules with the slots of the flit
  task automatic compare_red(input int half, input logic [NumSlots-1:0] valid,
                             input logic [NumSlots-1:0] som, input logic [NumSlots-1:0] eom);
    for (int i = 0; i < HalfSlots; i++) begin
      logic [GranuleWidth-1:0] granule;
      logic [GranuleWidth-1:0] expected;
      int slot;
      slot = half * HalfSlots + i;
      granule = red_granules[i*GranuleWidth+:GranuleWidth];
      expected = '0;
      if (valid[slot])
        expected = {1'b1, som[slot], eom[slot], 2'd2, slot_data[slot*GranuleBits+:GranuleBits]};
      if (granule !== expected) fail($sformatf("reduction granule of slot %0d differs", slot));
    end
    red_compared = red_compared + 1;
  endtask

  initial begin
    // Reset from an unknown state
    flush = 1'b0;
    engine_mode = 1'b0;
    in_valid = 1'b0;
    in_body = '0;
    rst_n = 1'b0;
    checking = 1'b1;
    repeat (ResetCycles) @(posedge clk);
    #1 rst_n = 1'b1;
    $display("%s: reset released at cycle %0d", TestName, cycle);
    repeat (2) @(posedge clk);
    #1;

    // Flit 0: a 3-granule message on VC 0 and an 11-granule start on VC 1
    clear_flit();
    put(0, 0, 1, 0);
    put(1, 0, 0, 0);
    put(2, 0, 0, 1);
    for (int i = 3; i < NumSlots; i++) put(i, 1, i == 3, 0);
    expect_vc(0, 14'h0007, 1, 3);
    expect_vc(1, 14'h3ff8, 0, 0);
    want_last[2] = 1'b1;
    send(0, 1'b0);
    $display("%s: flit 0 compared", TestName);

    // Flit 1: VC 1 ends after 5 more granules, a one-granule message on VC 3
    #1 clear_flit();
    for (int i = 0; i < 5; i++) put(i, 1, 0, i == 4);
    put(5, 3, 1, 1);
    expect_vc(1, 14'h001f, 1, 5);
    expect_vc(3, 14'h0020, 1, 1);
    want_last[4] = 1'b1;
    want_last[5] = 1'b1;
    send(1, 1'b0);
    $display("%s: flit 1 compared", TestName);

    // Flit 2: a continuation on VC 0 with no open message is dropped, and a 2-granule
    // message follows on VC 1
    #1 clear_flit();
    put(0, 0, 0, 0);
    put(1, 1, 1, 0);
    put(2, 1, 0, 1);
    expect_vc(1, 14'h0006, 1, 2);
    want_drop[0+:PosBits] = 1;
    want_last[2] = 1'b1;
    send(2, 1'b0);
    $display("%s: flit 2 compared", TestName);

    // Flit 3: in engine mode, 9 granules of VC 2 go to the engine, half a flit a cycle
    #1 clear_flit();
    for (int i = 0; i < 9; i++) put(i, 2, i == 0, i == 8);
    put(9, 0, 1, 1);
    expect_vc(0, 14'h0200, 1, 1);
    want_last[9] = 1'b1;
    send(3, 1'b1);
    compare_red(0, 14'h01ff, 14'h0001, 14'h0100);
    @(negedge clk);
    compare_red(1, 14'h01ff, 14'h0001, 14'h0100);
    @(negedge clk);
    if (red_valid !== '0) fail("reduction granules after the second half");
    $display("%s: flit 3 compared, reduction granules in two halves", TestName);

    // Flit 4: the same in link mode is framed on VC 2
    @(posedge clk);
    #1 clear_flit();
    for (int i = 0; i < 9; i++) put(i, 2, i == 0, i == 8);
    expect_vc(2, 14'h01ff, 1, 9);
    want_last[8] = 1'b1;
    send(4, 1'b0);
    if (red_valid !== '0) fail("reduction granules in link mode");
    $display("%s: flit 4 compared", TestName);
    repeat (4) @(posedge clk);

    // Check that every flit was compared
    $display("%s: %0d flits and %0d reduction halves compared", TestName, compared, red_compared);
    if (compared != NumFlits || red_compared != 2) fail("not every flit was compared");
    finish_test();
  end

endmodule
