// Reduction ALU unit testbench

module tb_red_alu;
  import lmg_pkg::*;

  localparam int unsigned Latency = 16;
  localparam int unsigned MaxBeats = 8192;
  localparam int unsigned GapCycles = 3;
  localparam int unsigned MaxReports = 20;
  localparam longint unsigned WatchdogCycles = 64'd2000 + 64'd8192 * 64'd4;

  // Control word fields, shared with gen.py
  localparam int unsigned CtrlRanksLsb = 4;
  localparam int unsigned CtrlInject = 8;
  localparam int unsigned CtrlStageLsb = 9;
  localparam int unsigned CtrlLaneLsb = 16;
  localparam int unsigned CtrlExpectError = 24;
  localparam int unsigned CtrlGap = 28;

  logic            clk;
  logic            rst_n;
  lmg_alu_req_t    alu_req;
  lmg_alu_inject_t alu_inject;
  lmg_alu_rsp_t    alu_rsp;

  lmg_red_alu u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .alu_req   (alu_req),
      .alu_inject(alu_inject),
      .alu_rsp   (alu_rsp)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Vectors
  logic        [         31:0] count_mem [       1];
  logic        [         31:0] ctrl_mem  [MaxBeats];
  logic        [BlockBits-1:0] rank0_mem [MaxBeats];
  logic        [BlockBits-1:0] rank1_mem [MaxBeats];
  logic        [BlockBits-1:0] rank2_mem [MaxBeats];
  logic        [BlockBits-1:0] rank3_mem [MaxBeats];
  logic        [BlockBits-1:0] expect_mem[MaxBeats];
  int unsigned                 num_beats;

  task automatic load(input string dir, input string name, output string path);
    int fd;
    path = {dir, "/", name};
    fd   = $fopen(path, "r");
    if (fd == 0) $fatal(1, "tb_red_alu: cannot open %s", path);
    $fclose(fd);
  endtask

  initial begin
    string dir;
    string path;
    if (!$value$plusargs("vectors=%s", dir)) $fatal(1, "tb_red_alu: +vectors=DIR missing");
    load(dir, "count.hex", path);
    $readmemh(path, count_mem);
    load(dir, "ctrl.hex", path);
    $readmemh(path, ctrl_mem);
    load(dir, "rank0.hex", path);
    $readmemh(path, rank0_mem);
    load(dir, "rank1.hex", path);
    $readmemh(path, rank1_mem);
    load(dir, "rank2.hex", path);
    $readmemh(path, rank2_mem);
    load(dir, "rank3.hex", path);
    $readmemh(path, rank3_mem);
    load(dir, "expect.hex", path);
    $readmemh(path, expect_mem);
    num_beats = count_mem[0];
    if (num_beats == 0 || num_beats > MaxBeats) begin
      $fatal(1, "tb_red_alu: bad beat count %0d", num_beats);
    end
    if ($isunknown(ctrl_mem[num_beats-1]) || $isunknown(expect_mem[num_beats-1])) begin
      $fatal(1, "tb_red_alu: vector files shorter than %0d beats", num_beats);
    end
    $display("tb_red_alu: %0d beats from %s", num_beats, dir);
  end

  // Tag made up from the beat number
  function automatic lmg_red_tag_t beat_tag(input int unsigned beat);
    lmg_red_tag_t tag;
    logic [6:0] ctrl;
    ctrl = ctrl_mem[beat][6:0];
    tag.context_id = 8'(beat) ^ 8'h5A;
    tag.chunk = 16'(beat * 7);
    tag.fmt = lmg_fmt_e'(ctrl[1:0]);
    tag.op = lmg_op_e'(ctrl[3:2]);
    tag.ranks = ctrl[CtrlRanksLsb+:3];
    tag.poison = beat[2];
    tag.checksum_sum = beat * 32'h9E37_79B9;
    return tag;
  endfunction

  // Cycle count and watchdog
  longint unsigned cycle;
  longint unsigned watchdog_limit;

  initial begin
    cycle = 0;
    watchdog_limit = WatchdogCycles;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) $fatal(1, "tb_red_alu: watchdog at cycle %0d", cycle);
  end

  // Driver, one beat per cycle except before a beat marked with a gap
  int unsigned issued;
  bit          driving_done;

  initial begin
    rst_n = 1'b0;
    alu_req = '0;
    alu_inject = '0;
    issued = 0;
    driving_done = 1'b0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    for (int unsigned beat = 0; beat < num_beats; beat++) begin
      logic [31:0] ctrl;
      ctrl = ctrl_mem[beat];
      if (ctrl[CtrlGap]) begin
        alu_req.valid <= 1'b0;
        alu_inject <= '0;
        repeat (GapCycles) @(posedge clk);
      end
      alu_req.valid <= 1'b1;
      alu_req.tag <= beat_tag(beat);
      alu_req.operand[0] <= rank0_mem[beat];
      alu_req.operand[1] <= rank1_mem[beat];
      alu_req.operand[2] <= rank2_mem[beat];
      alu_req.operand[3] <= rank3_mem[beat];
      alu_inject.valid <= ctrl[CtrlInject];
      alu_inject.stage <= ctrl[CtrlStageLsb+:2];
      alu_inject.lane <= ctrl[CtrlLaneLsb+:6];
      @(posedge clk);
      issued++;
      if (issued % 500 == 0) $display("tb_red_alu: issued %0d beats", issued);
    end
    alu_req.valid <= 1'b0;
    alu_inject <= '0;
    driving_done = 1'b1;
  end

  // Monitor and scoreboard
  int unsigned     accepted;
  int unsigned     checked;
  int unsigned     mismatches;
  int unsigned     error_beats;
  longint unsigned issue_cycle [$];

  initial begin
    accepted = 0;
    checked = 0;
    mismatches = 0;
    error_beats = 0;
  end

  task automatic report(input string what);
    mismatches++;
    if (mismatches <= MaxReports) $display("tb_red_alu: MISMATCH beat %0d: %s", checked, what);
    if (mismatches == MaxReports) $fatal(1, "tb_red_alu: too many mismatches");
  endtask

  initial
    forever begin
      @(posedge clk);
      if (rst_n && alu_req.valid) begin
        issue_cycle.push_back(cycle);
        accepted++;
      end
      if (!rst_n && alu_rsp.valid) $fatal(1, "tb_red_alu: response during reset");
      if (rst_n && alu_rsp.valid) begin
        logic            [         31:0] ctrl;
        logic            [BlockBits-1:0] want;
        lmg_red_tag_t                    want_tag;
        longint unsigned                 issued_at;
        if (checked >= accepted || issue_cycle.size() == 0) begin
          $fatal(1, "tb_red_alu: response without a beat at cycle %0d", cycle);
        end
        issued_at = issue_cycle.pop_front();
        ctrl = ctrl_mem[checked];
        want = expect_mem[checked];
        want_tag = beat_tag(checked);
        if (cycle - issued_at != 64'(Latency)) begin
          report($sformatf("latency %0d cycles, expected %0d", cycle - issued_at, Latency));
        end
        if (alu_rsp.tag !== want_tag) report("tag changed");
        if (alu_rsp.check_error !== ctrl[CtrlExpectError]) begin
          report($sformatf(
                 "check_error %b, expected %b (inject %b stage %0d lane %0d)",
                 alu_rsp.check_error,
                 ctrl[CtrlExpectError],
                 ctrl[CtrlInject],
                 ctrl[CtrlStageLsb+:2],
                 ctrl[CtrlLaneLsb+:6]
                 ));
        end
        if (alu_rsp.check_error) error_beats++;
        if (alu_rsp.result !== want) begin
          for (int unsigned w = 0; w < BlockWords; w++) begin
            if (alu_rsp.result[32*w+:32] !== want[32*w+:32]) begin
              report($sformatf(
                     "fmt %0d op %0d ranks %0d word %0d: got %08h expected %08h",
                     ctrl[1:0],
                     ctrl[3:2],
                     ctrl[CtrlRanksLsb+:3],
                     w,
                     alu_rsp.result[32*w+:32],
                     want[32*w+:32]
                     ));
              $display("tb_red_alu:   operands %08h %08h %08h %08h", rank0_mem[checked][32*w+:32],
                       rank1_mem[checked][32*w+:32], rank2_mem[checked][32*w+:32],
                       rank3_mem[checked][32*w+:32]);
            end
          end
        end
        checked++;
        if (checked % 500 == 0) $display("tb_red_alu: checked %0d beats", checked);
      end
    end

  // End of test
  initial begin
    wait (driving_done);
    repeat (Latency + 8) @(posedge clk);
    if (checked != num_beats) begin
      $fatal(1, "tb_red_alu: %0d of %0d beats came back", checked, num_beats);
    end
    if (mismatches != 0) $fatal(1, "tb_red_alu: %0d mismatches", mismatches);
    $display("tb_red_alu: %0d beats checked bit for bit, latency %0d cycles, %0d flagged beats",
             checked, Latency, error_beats);
    $display("PASS tb_red_alu");
    $finish;
  end

endmodule
