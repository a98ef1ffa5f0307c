// CRC unit testbench

module tb_crc;
  import lmg_pkg::*;

  localparam int unsigned MaxVectors = 4096;
  localparam int unsigned FlagBits = 8;
  localparam int unsigned VectorBits = FlagBits + FlitBits;
  localparam int unsigned GenLatency = 2;
  localparam int unsigned CheckLatency = 3;
  localparam int unsigned WatchdogCycles = 100000;
  localparam int ResetFlits = 40;
  localparam int unsigned CrcBits = CrcBytes * 8;
  localparam logic [FlagBits-1:0] FlagGood = 8'h01;
  localparam logic [FlagBits-1:0] FlagError = 8'h02;
  localparam logic [FlagBits-1:0] FlagBad = 8'h01;
  localparam logic [FlagBits-1:0] FlagUnread = 8'hFF;

  typedef logic [VectorBits-1:0] vector_t;

  logic         clk;
  logic         rst_n;
  int unsigned  cycle;
  string        vector_dir;
  bit           in_reset_phase;

  vector_t      gen_in          [MaxVectors];
  vector_t      gen_exp         [MaxVectors];
  vector_t      check_in        [MaxVectors];
  vector_t      check_exp       [MaxVectors];
  vector_t      chain_in        [MaxVectors];
  vector_t      chain_flip      [MaxVectors];
  vector_t      chain_exp       [MaxVectors];
  int           gen_count;
  int           check_count;
  int           chain_count;

  lmg_half_t    gen_half;
  lmg_half_t    gen_out;
  lmg_half_t    check_half;
  logic         check_stray;
  logic         check_bad;
  lmg_rx_flit_t check_flit;
  lmg_rx_ctl_t  check_ctl;
  logic         check_error;
  lmg_half_t    chain_half;
  lmg_half_t    chain_mid;
  lmg_half_t    chain_hit;
  lmg_rx_flit_t chain_flit;
  lmg_rx_ctl_t  chain_ctl;
  logic         chain_error;
  int           chain_mid_index;

  lmg_half_t    unused_half     [         3];
  lmg_rx_flit_t unused_flit     [         3];
  lmg_rx_ctl_t  unused_ctl      [         3];
  logic         unused_error    [         3];

  // Units under test
  lmg_crc #(
      .Check(1'b0)
  ) u_gen (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_half  (gen_half),
      .in_bad   (1'b0),
      .out_half (gen_out),
      .out_flit (unused_flit[0]),
      .out_ctl  (unused_ctl[0]),
      .crc_error(unused_error[0])
  );

  lmg_crc #(
      .Check(1'b1)
  ) u_check (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_half  (check_half),
      .in_bad   (check_bad),
      .out_half (unused_half[0]),
      .out_flit (check_flit),
      .out_ctl  (check_ctl),
      .crc_error(check_error)
  );

  lmg_crc #(
      .Check(1'b0)
  ) u_chain_gen (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_half  (chain_half),
      .in_bad   (1'b0),
      .out_half (chain_mid),
      .out_flit (unused_flit[1]),
      .out_ctl  (unused_ctl[1]),
      .crc_error(unused_error[1])
  );

  lmg_crc #(
      .Check(1'b1)
  ) u_chain_check (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_half  (chain_hit),
      .in_bad   (1'b0),
      .out_half (unused_half[1]),
      .out_flit (chain_flit),
      .out_ctl  (chain_ctl),
      .crc_error(chain_error)
  );

  // Flip chain bits between generator and checker
  always_comb begin
    vector_t flip;
    flip = chain_flip[chain_mid_index/2];
    chain_hit = chain_mid;
    chain_hit.data ^= chain_mid.second ? flip[FlitBits-1:HalfBits] : flip[HalfBits-1:0];
  end

  // Clock, cycle count and watchdog
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "tb_crc: watchdog expired at cycle %0d", cycle);
    end
  end

  function automatic logic [HalfBits-1:0] half_of(input vector_t vector, input bit second);
    return second ? vector[FlitBits-1:HalfBits] : vector[HalfBits-1:0];
  endfunction

  function automatic logic [FlagBits-1:0] flags_of(input vector_t vector);
    return vector[VectorBits-1:FlitBits];
  endfunction

  task automatic load(input string name, ref vector_t memory[MaxVectors], input int count);
    int handle;
    string path;
    path   = {vector_dir, "/", name};
    handle = $fopen(path, "r");
    if (handle == 0) begin
      $fatal(1, "tb_crc: cannot open %s", path);
    end
    $fclose(handle);
    for (int n = 0; n < MaxVectors; n++) begin
      memory[n] = '1;
    end
    $readmemh(path, memory);
    for (int n = 0; n < count; n++) begin
      if (flags_of(memory[n]) == FlagUnread) begin
        $fatal(1, "tb_crc: %s has fewer than %0d vectors", path, count);
      end
    end
    $display("tb_crc: loaded %0d vectors from %s", count, path);
  endtask

  function automatic logic [HalfBits-1:0] random_half();
    logic [HalfBits-1:0] data;
    for (int w = 0; w < HalfBits / 32; w++) begin
      data[w*32+:32] = $urandom;
    end
    return data;
  endfunction

  // Gap of idle cycles, mostly none
  function automatic int gap();
    return ($urandom_range(0, 3) == 0) ? int'($urandom_range(1, 3)) : 0;
  endfunction

  // Generator stimulus, halves back to back
  task automatic drive_gen(input int count);
    for (int n = 0; n < count; n++) begin
      repeat (gap()) begin
        @(posedge clk);
        gen_half <= '0;
      end
      @(posedge clk);
      gen_half <= '{valid: 1'b1, second: 1'b0, data: half_of(gen_in[n], 1'b0)};
      @(posedge clk);
      gen_half <= '{valid: 1'b1, second: 1'b1, data: half_of(gen_in[n], 1'b1)};
    end
    @(posedge clk);
    gen_half <= '0;
    $display("tb_crc: generator stimulus done, %0d flits", count);
  endtask

  // Checker stimulus, bubbles between and around halves
  task automatic drive_check(input int count);
    for (int n = 0; n < count; n++) begin
      repeat (gap()) begin
        @(posedge clk);
        check_half <= '0;
      end
      // A lone second half is dropped, a repeated first half replaces the older one
      if (n % 29 == 7 || n % 29 == 19) begin
        @(posedge clk);
        check_half  <= '{valid: 1'b1, second: n % 29 == 7, data: random_half()};
        check_stray <= 1'b1;
      end
      @(posedge clk);
      check_half  <= '{valid: 1'b1, second: 1'b0, data: half_of(check_in[n], 1'b0)};
      check_stray <= 1'b0;
      check_bad   <= $urandom_range(0, 1) == 1;
      repeat (gap()) begin
        @(posedge clk);
        check_half <= '0;
        check_bad  <= $urandom_range(0, 1) == 1;
      end
      @(posedge clk);
      check_half <= '{valid: 1'b1, second: 1'b1, data: half_of(check_in[n], 1'b1)};
      check_bad  <= (flags_of(check_in[n]) & FlagBad) != '0;
      if (n % 500 == 499) begin
        $display("tb_crc: checker stimulus at flit %0d", n + 1);
      end
    end
    @(posedge clk);
    check_half <= '0;
    check_bad  <= 1'b0;
    $display("tb_crc: checker stimulus done, %0d flits", count);
  endtask

  task automatic drive_chain(input int count);
    for (int n = 0; n < count; n++) begin
      repeat (gap()) begin
        @(posedge clk);
        chain_half <= '0;
      end
      @(posedge clk);
      chain_half <= '{valid: 1'b1, second: 1'b0, data: half_of(chain_in[n], 1'b0)};
      @(posedge clk);
      chain_half <= '{valid: 1'b1, second: 1'b1, data: half_of(chain_in[n], 1'b1)};
    end
    @(posedge clk);
    chain_half <= '0;
    $display("tb_crc: chain stimulus done, %0d flits", count);
  endtask

  // Scoreboards. Inputs are seen on the same edge the unit samples them.
  int unsigned gen_in_halves;
  int unsigned gen_out_halves;
  int unsigned gen_time_q[$];
  int unsigned check_in_flits;
  int unsigned check_out_flits;
  int unsigned check_time_q[$];
  int unsigned check_good;
  int unsigned check_failed;
  int unsigned chain_in_flits;
  int unsigned chain_out_flits;
  int unsigned chain_time_q[$];

  always @(posedge clk) begin
    if (rst_n) begin
      // Generator
      if (gen_half.valid) begin
        if (gen_half.second != gen_in_halves[0]) begin
          $fatal(1, "tb_crc: generator stimulus out of order");
        end
        gen_time_q.push_back(cycle);
        gen_in_halves++;
      end
      if (gen_out.valid) begin
        int unsigned flit;
        int unsigned start;
        flit = gen_out_halves / 2;
        if (gen_time_q.size() == 0) begin
          $fatal(1, "tb_crc: generator output with no input");
        end
        start = gen_time_q.pop_front();
        if (cycle - start != GenLatency) begin
          $fatal(1, "tb_crc: generator latency %0d, expected %0d", cycle - start, GenLatency);
        end
        if (gen_out.second != gen_out_halves[0]) begin
          $fatal(1, "tb_crc: generator half order wrong at flit %0d", flit);
        end
        if (gen_out.data != half_of(gen_exp[flit], gen_out.second)) begin
          $fatal(1, "tb_crc: generator flit %0d half %0d mismatch, CRC %h expected %h", flit,
                 gen_out.second, gen_out.data[HalfBits-1-CrcBits-64+:CrcBits],
                 gen_exp[flit][FlitBits-1-CrcBits-64+:CrcBits]);
        end
        gen_out_halves++;
      end

      // Checker
      if (check_half.valid && check_half.second && !check_stray) begin
        check_time_q.push_back(cycle);
        check_in_flits++;
      end
      if (check_flit.valid) begin
        logic        [FlagBits-1:0] flags;
        int unsigned                start;
        flags = flags_of(check_exp[check_out_flits]);
        if (check_time_q.size() == 0) begin
          $fatal(1, "tb_crc: checker output with no input");
        end
        start = check_time_q.pop_front();
        if (cycle - start != CheckLatency) begin
          $fatal(1, "tb_crc: checker latency %0d, expected %0d", cycle - start, CheckLatency);
        end
        if (check_flit.good != ((flags & FlagGood) != '0)) begin
          $fatal(1, "tb_crc: checker flit %0d good %0b, expected flags %h", check_out_flits,
                 check_flit.good, flags);
        end
        if (check_error != ((flags & FlagError) != '0)) begin
          $fatal(1, "tb_crc: checker flit %0d crc_error %0b, expected flags %h", check_out_flits,
                 check_error, flags);
        end
        if (check_flit.data != check_exp[check_out_flits][FlitBits-1:0]) begin
          $fatal(1, "tb_crc: checker flit %0d data mismatch", check_out_flits);
        end
        if (check_ctl.valid != check_flit.good) begin
          $fatal(1, "tb_crc: checker flit %0d header valid %0b", check_out_flits, check_ctl.valid);
        end
        if (check_ctl.valid &&
            check_ctl.header != lmg_header_t'(check_exp[check_out_flits][HeaderBytes*8-1:0])) begin
          $fatal(1, "tb_crc: checker flit %0d header mismatch", check_out_flits);
        end
        if (check_flit.good) begin
          check_good++;
        end else begin
          check_failed++;
        end
        check_out_flits++;
      end else if (check_ctl.valid || check_error) begin
        $fatal(1, "tb_crc: checker status without a flit");
      end

      // Generator into checker
      if (chain_mid.valid) begin
        chain_mid_index <= chain_mid_index + 1;
      end
      if (chain_half.valid && chain_half.second) begin
        chain_time_q.push_back(cycle);
        chain_in_flits++;
      end
      if (chain_flit.valid) begin
        logic        [FlagBits-1:0] flags;
        int unsigned                start;
        flags = flags_of(chain_exp[chain_out_flits]);
        start = chain_time_q.pop_front();
        if (cycle - start != GenLatency + CheckLatency) begin
          $fatal(1, "tb_crc: chain latency %0d, expected %0d", cycle - start,
                 GenLatency + CheckLatency);
        end
        if (chain_flit.good != ((flags & FlagGood) != '0) ||
            chain_error != ((flags & FlagError) != '0)) begin
          $fatal(1, "tb_crc: chain flit %0d good %0b error %0b, expected flags %h",
                 chain_out_flits, chain_flit.good, chain_error, flags);
        end
        if (chain_flit.data != chain_exp[chain_out_flits][FlitBits-1:0]) begin
          $fatal(1, "tb_crc: chain flit %0d data mismatch", chain_out_flits);
        end
        if (chain_ctl.valid != chain_flit.good) begin
          $fatal(1, "tb_crc: chain flit %0d header valid %0b", chain_out_flits, chain_ctl.valid);
        end
        if (chain_ctl.valid &&
            chain_ctl.header != lmg_header_t'(chain_exp[chain_out_flits][HeaderBytes*8-1:0])) begin
          $fatal(1, "tb_crc: chain flit %0d header mismatch", chain_out_flits);
        end
        chain_out_flits++;
      end
    end else begin
      chain_mid_index <= 0;
    end
    if (!rst_n && in_reset_phase) begin
      if (gen_out.valid || check_flit.valid || check_ctl.valid || check_error || chain_mid.valid
          || chain_flit.valid || chain_ctl.valid || chain_error) begin
        $fatal(1, "tb_crc: output valid during reset");
      end
    end
  end

  task automatic check_totals(input int gen_total, input int check_total, input int chain_total);
    repeat (20) @(posedge clk);
    if (gen_out_halves != 2 * gen_total || gen_in_halves != 2 * gen_total) begin
      $fatal(1, "tb_crc: generator handed on %0d of %0d halves", gen_out_halves, 2 * gen_total);
    end
    if (check_out_flits != check_total || check_in_flits != check_total) begin
      $fatal(1, "tb_crc: checker handed on %0d of %0d flits", check_out_flits, check_total);
    end
    if (chain_out_flits != chain_total || chain_in_flits != chain_total) begin
      $fatal(1, "tb_crc: chain handed on %0d of %0d flits", chain_out_flits, chain_total);
    end
  endtask

  // Forget flits lost in the reset
  task automatic clear_scoreboards();
    gen_in_halves   = 0;
    gen_out_halves  = 0;
    check_in_flits  = 0;
    check_out_flits = 0;
    chain_in_flits  = 0;
    chain_out_flits = 0;
    gen_time_q.delete();
    check_time_q.delete();
    chain_time_q.delete();
  endtask

  initial begin
    int handle;
    cycle           = 0;
    in_reset_phase  = 1'b0;
    rst_n           = 1'b0;
    gen_half        = '0;
    check_half      = '0;
    check_stray     = 1'b0;
    check_bad       = 1'b0;
    chain_half      = '0;

    if (!$value$plusargs("vectors=%s", vector_dir)) begin
      $fatal(1, "tb_crc: no +vectors=DIR given");
    end
    handle = $fopen({vector_dir, "/counts.txt"}, "r");
    if (handle == 0) begin
      $fatal(1, "tb_crc: cannot open %s/counts.txt", vector_dir);
    end
    if ($fscanf(handle, "%d %d %d", gen_count, check_count, chain_count) != 3) begin
      $fatal(1, "tb_crc: cannot parse counts.txt");
    end
    $fclose(handle);
    if (gen_count <= 0 || check_count <= 0 || chain_count <= 0 || gen_count > MaxVectors
        || check_count > MaxVectors || chain_count > MaxVectors) begin
      $fatal(1, "tb_crc: bad vector counts %0d %0d %0d", gen_count, check_count, chain_count);
    end
    load("gen_in.hex", gen_in, gen_count);
    load("gen_exp.hex", gen_exp, gen_count);
    load("check_in.hex", check_in, check_count);
    load("check_exp.hex", check_exp, check_count);
    load("chain_in.hex", chain_in, chain_count);
    load("chain_flip.hex", chain_flip, chain_count);
    load("chain_exp.hex", chain_exp, chain_count);

    // Reset from a random state
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    $display("tb_crc: reset released at cycle %0d", cycle);

    fork
      drive_gen(gen_count);
      drive_check(check_count);
      drive_chain(chain_count);
    join
    check_totals(gen_count, check_count, chain_count);
    $display("tb_crc: generator %0d flits, checker %0d good and %0d failed, chain %0d flits",
             gen_count, check_good, check_failed, chain_count);

    // Reset in mid-flit, then a lone second half in the first cycle after it
    @(posedge clk);
    gen_half   <= '{valid: 1'b1, second: 1'b0, data: half_of(gen_in[0], 1'b0)};
    check_half <= '{valid: 1'b1, second: 1'b0, data: half_of(check_in[0], 1'b0)};
    chain_half <= '{valid: 1'b1, second: 1'b0, data: half_of(chain_in[0], 1'b0)};
    @(posedge clk);
    gen_half   <= '{valid: 1'b1, second: 1'b1, data: half_of(gen_in[0], 1'b1)};
    check_half <= '0;
    chain_half <= '{valid: 1'b1, second: 1'b1, data: half_of(chain_in[0], 1'b1)};
    @(posedge clk);
    gen_half   <= '0;
    chain_half <= '0;
    rst_n      <= 1'b0;
    in_reset_phase = 1'b1;
    repeat (3) @(posedge clk);
    clear_scoreboards();
    rst_n <= 1'b1;
    @(posedge clk);
    check_half  <= '{valid: 1'b1, second: 1'b1, data: half_of(check_in[0], 1'b1)};
    check_stray <= 1'b1;
    $display("tb_crc: reset in mid-traffic, restarting at cycle %0d", cycle);
    fork
      drive_gen(ResetFlits);
      drive_check(ResetFlits);
      drive_chain(ResetFlits);
    join
    check_totals(ResetFlits, ResetFlits, ResetFlits);
    $display("tb_crc: %0d flits per stream after reset", ResetFlits);
    $display("PASS tb_crc");
    $finish;
  end

endmodule
