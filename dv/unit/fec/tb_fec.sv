// FEC unit testbench

module tb_fec;
  import lmg_pkg::*;

  localparam int unsigned MaxVectors = 2048;
  localparam int unsigned FlagBits = 8;
  localparam int unsigned VectorBits = FlagBits + FlitBits;
  localparam int unsigned EncodeLatency = 2;
  localparam int unsigned DecodeFirstLatency = 4;
  localparam int unsigned DecodeSecondLatency = 5;
  localparam int unsigned WatchdogCycles = 100000;
  localparam int ResetFlits = 40;
  localparam int unsigned NumKinds = 6;
  localparam int unsigned KindDouble = 4;
  localparam logic [FlagBits-1:0] FlagFlagOnly = 8'h01;
  localparam logic [FlagBits-1:0] FlagUncorrectable = 8'h01;
  localparam logic [FlagBits-1:0] FlagCorrected = 8'h02;
  localparam logic [FlagBits-1:0] FlagUnread = 8'hFF;

  typedef logic [VectorBits-1:0] vector_t;

  logic        clk;
  logic        rst_n;
  int unsigned cycle;
  string       vector_dir;
  bit          in_reset_phase;

  vector_t     enc_in              [MaxVectors];
  vector_t     enc_exp             [MaxVectors];
  vector_t     dec_in              [MaxVectors];
  vector_t     dec_exp             [MaxVectors];
  vector_t     chain_in            [MaxVectors];
  vector_t     chain_err           [MaxVectors];
  vector_t     chain_exp           [MaxVectors];
  int          enc_count;
  int          dec_count;
  int          chain_count;

  lmg_half_t   enc_half;
  lmg_half_t   enc_out;
  lmg_half_t   dec_half;
  logic        dec_stray;
  logic        dec_flag_only;
  lmg_half_t   dec_out;
  logic        dec_uncorrectable;
  logic        dec_corrected;
  lmg_half_t   chain_half;
  lmg_half_t   chain_mid;
  lmg_half_t   chain_hit;
  lmg_half_t   chain_out;
  logic        chain_uncorrectable;
  logic        chain_corrected;
  int          chain_mid_index;
  logic        unused_status       [         4];

  // Units under test
  lmg_fec #(
      .Decode(1'b0)
  ) u_enc (
      .clk              (clk),
      .rst_n            (rst_n),
      .flag_only        (1'b0),
      .in_half          (enc_half),
      .out_half         (enc_out),
      .out_uncorrectable(unused_status[0]),
      .out_corrected    (unused_status[1])
  );

  lmg_fec #(
      .Decode(1'b1)
  ) u_dec (
      .clk              (clk),
      .rst_n            (rst_n),
      .flag_only        (dec_flag_only),
      .in_half          (dec_half),
      .out_half         (dec_out),
      .out_uncorrectable(dec_uncorrectable),
      .out_corrected    (dec_corrected)
  );

  lmg_fec #(
      .Decode(1'b0)
  ) u_chain_enc (
      .clk              (clk),
      .rst_n            (rst_n),
      .flag_only        (1'b0),
      .in_half          (chain_half),
      .out_half         (chain_mid),
      .out_uncorrectable(unused_status[2]),
      .out_corrected    (unused_status[3])
  );

  lmg_fec #(
      .Decode(1'b1)
  ) u_chain_dec (
      .clk              (clk),
      .rst_n            (rst_n),
      .flag_only        (1'b0),
      .in_half          (chain_hit),
      .out_half         (chain_out),
      .out_uncorrectable(chain_uncorrectable),
      .out_corrected    (chain_corrected)
  );

  // Hit chain symbols between encoder and decoder
  always_comb begin
    vector_t error;
    error = chain_err[chain_mid_index/2];
    chain_hit = chain_mid;
    chain_hit.data ^= chain_mid.second ? error[FlitBits-1:HalfBits] : error[HalfBits-1:0];
  end

  // Clock, cycle count and watchdog
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "tb_fec: watchdog expired at cycle %0d", cycle);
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
      $fatal(1, "tb_fec: cannot open %s", path);
    end
    $fclose(handle);
    for (int n = 0; n < MaxVectors; n++) begin
      memory[n] = '1;
    end
    $readmemh(path, memory);
    for (int n = 0; n < count; n++) begin
      if (flags_of(memory[n]) == FlagUnread) begin
        $fatal(1, "tb_fec: %s has fewer than %0d vectors", path, count);
      end
    end
    $display("tb_fec: loaded %0d vectors from %s", count, path);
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

  // Encoder stimulus, halves back to back
  task automatic drive_enc(input int count);
    for (int n = 0; n < count; n++) begin
      repeat (gap()) begin
        @(posedge clk);
        enc_half <= '0;
      end
      @(posedge clk);
      enc_half <= '{valid: 1'b1, second: 1'b0, data: half_of(enc_in[n], 1'b0)};
      @(posedge clk);
      enc_half <= '{valid: 1'b1, second: 1'b1, data: half_of(enc_in[n], 1'b1)};
    end
    @(posedge clk);
    enc_half <= '0;
    $display("tb_fec: encoder stimulus done, %0d flits", count);
  endtask

  // Decoder stimulus, bubbles between and around halves. The mode changes
  // only once the decoder is empty.
  int unsigned dec_in_flits;
  int unsigned dec_out_flits;

  task automatic drive_dec(input int count);
    for (int n = 0; n < count; n++) begin
      logic flag_only;
      flag_only = (flags_of(dec_in[n]) & FlagFlagOnly) != '0;
      if (flag_only != dec_flag_only) begin
        @(posedge clk);
        dec_half <= '0;
        while (dec_out_flits != dec_in_flits) begin
          @(posedge clk);
        end
        dec_flag_only <= flag_only;
        $display("tb_fec: decoder flag-only mode %0b from flit %0d", flag_only, n);
      end
      repeat (gap()) begin
        @(posedge clk);
        dec_half <= '0;
      end
      // A lone second half is dropped, a repeated first half replaces the older one
      if (n % 29 == 7 || n % 29 == 19) begin
        @(posedge clk);
        dec_half  <= '{valid: 1'b1, second: n % 29 == 7, data: random_half()};
        dec_stray <= 1'b1;
      end
      @(posedge clk);
      dec_half  <= '{valid: 1'b1, second: 1'b0, data: half_of(dec_in[n], 1'b0)};
      dec_stray <= 1'b0;
      repeat (gap()) begin
        @(posedge clk);
        dec_half <= '0;
      end
      @(posedge clk);
      dec_half <= '{valid: 1'b1, second: 1'b1, data: half_of(dec_in[n], 1'b1)};
      if (n % 250 == 249) begin
        $display("tb_fec: decoder stimulus at flit %0d", n + 1);
      end
    end
    @(posedge clk);
    dec_half <= '0;
    $display("tb_fec: decoder stimulus done, %0d flits", count);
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
    $display("tb_fec: chain stimulus done, %0d flits", count);
  endtask

  // Scoreboards. Inputs are seen on the same edge the unit samples them.
  int unsigned enc_in_halves;
  int unsigned enc_out_halves;
  int unsigned enc_time_q[$];
  int unsigned dec_time_q[$];
  int unsigned dec_out_halves;
  int unsigned dec_start;
  int unsigned kind_count[NumKinds];
  int unsigned double_uncorrectable;
  int unsigned double_miscorrected;
  int unsigned dec_corrected_flits;
  int unsigned dec_uncorrectable_flits;
  int unsigned chain_in_flits;
  int unsigned chain_out_halves;
  int unsigned chain_time_q[$];
  int unsigned chain_start;

  always @(posedge clk) begin
    if (rst_n) begin
      // Encoder
      if (enc_half.valid) begin
        enc_time_q.push_back(cycle);
        enc_in_halves++;
      end
      if (enc_out.valid) begin
        int unsigned flit;
        int unsigned start;
        flit = enc_out_halves / 2;
        if (enc_time_q.size() == 0) begin
          $fatal(1, "tb_fec: encoder output with no input");
        end
        start = enc_time_q.pop_front();
        if (cycle - start != EncodeLatency) begin
          $fatal(1, "tb_fec: encoder latency %0d, expected %0d", cycle - start, EncodeLatency);
        end
        if (enc_out.second != enc_out_halves[0]) begin
          $fatal(1, "tb_fec: encoder half order wrong at flit %0d", flit);
        end
        if (enc_out.data != half_of(enc_exp[flit], enc_out.second)) begin
          $fatal(1, "tb_fec: encoder flit %0d half %0d mismatch, parity %h expected %h", flit,
                 enc_out.second, enc_out.data[HalfBits-1-:ParityBytes*8],
                 enc_exp[flit][FlitBits-1-:ParityBytes*8]);
        end
        enc_out_halves++;
      end

      // Decoder
      if (dec_half.valid && dec_half.second && !dec_stray) begin
        dec_time_q.push_back(cycle);
        dec_in_flits++;
      end
      if (dec_out.valid) begin
        vector_t                    expect_vector;
        logic        [FlagBits-1:0] flags;
        int unsigned                kind;
        expect_vector = dec_exp[dec_out_flits];
        flags = flags_of(expect_vector) & 8'h0F;
        kind = int'(expect_vector[VectorBits-1-:4]);
        if (dec_out.second != dec_out_halves[0]) begin
          $fatal(1, "tb_fec: decoder half order wrong at flit %0d", dec_out_flits);
        end
        if (!dec_out.second) begin
          if (dec_time_q.size() == 0) begin
            $fatal(1, "tb_fec: decoder output with no input");
          end
          dec_start = dec_time_q.pop_front();
          if (cycle - dec_start != DecodeFirstLatency) begin
            $fatal(1, "tb_fec: decoder half 0 latency %0d, expected %0d", cycle - dec_start,
                   DecodeFirstLatency);
          end
          if (dec_uncorrectable || dec_corrected) begin
            $fatal(1, "tb_fec: decoder status with half 0 of flit %0d", dec_out_flits);
          end
        end else begin
          if (cycle - dec_start != DecodeSecondLatency) begin
            $fatal(1, "tb_fec: decoder half 1 latency %0d, expected %0d", cycle - dec_start,
                   DecodeSecondLatency);
          end
          if (dec_uncorrectable != ((flags & FlagUncorrectable) != '0) ||
              dec_corrected != ((flags & FlagCorrected) != '0)) begin
            $fatal(1, "tb_fec: decoder flit %0d (kind %0d) uncorrectable %0b corrected %0b, %s %h",
                   dec_out_flits, kind, dec_uncorrectable, dec_corrected, "expected flags", flags);
          end
          kind_count[kind]++;
          if (kind == KindDouble) begin
            if (dec_uncorrectable) begin
              double_uncorrectable++;
            end else begin
              double_miscorrected++;
            end
          end
          if (dec_uncorrectable) begin
            dec_uncorrectable_flits++;
          end
          if (dec_corrected) begin
            dec_corrected_flits++;
          end
        end
        if (dec_out.data != half_of(expect_vector, dec_out.second)) begin
          $fatal(1, "tb_fec: decoder flit %0d (kind %0d) half %0d data mismatch", dec_out_flits,
                 kind, dec_out.second);
        end
        if (dec_out.second) begin
          dec_out_flits++;
        end
        dec_out_halves++;
      end else if (dec_uncorrectable || dec_corrected) begin
        $fatal(1, "tb_fec: decoder status without a half");
      end

      // Encoder into decoder
      if (chain_mid.valid) begin
        chain_mid_index <= chain_mid_index + 1;
      end
      if (chain_half.valid && chain_half.second) begin
        chain_time_q.push_back(cycle);
        chain_in_flits++;
      end
      if (chain_out.valid) begin
        int unsigned flit;
        flit = chain_out_halves / 2;
        if (chain_out.second != chain_out_halves[0]) begin
          $fatal(1, "tb_fec: chain half order wrong at flit %0d", flit);
        end
        if (!chain_out.second) begin
          chain_start = chain_time_q.pop_front();
        end else begin
          if (cycle - chain_start != EncodeLatency + DecodeSecondLatency) begin
            $fatal(1, "tb_fec: chain latency %0d, expected %0d", cycle - chain_start,
                   EncodeLatency + DecodeSecondLatency);
          end
          if (chain_uncorrectable != ((flags_of(
                  chain_exp[flit]
              ) & FlagUncorrectable) != '0) || chain_corrected != ((flags_of(
                  chain_exp[flit]
              ) & FlagCorrected) != '0)) begin
            $fatal(1, "tb_fec: chain flit %0d uncorrectable %0b corrected %0b, expected flags %h",
                   flit, chain_uncorrectable, chain_corrected, flags_of(chain_exp[flit]));
          end
        end
        if (chain_out.data != half_of(chain_exp[flit], chain_out.second)) begin
          $fatal(1, "tb_fec: chain flit %0d half %0d data mismatch", flit, chain_out.second);
        end
        chain_out_halves++;
      end
    end else begin
      chain_mid_index <= 0;
    end
    if (!rst_n && in_reset_phase) begin
      if (enc_out.valid || dec_out.valid || dec_uncorrectable || dec_corrected || chain_mid.valid
          || chain_out.valid || chain_uncorrectable || chain_corrected) begin
        $fatal(1, "tb_fec: output valid during reset");
      end
    end
  end

  task automatic check_totals(input int enc_total, input int dec_total, input int chain_total);
    repeat (20) @(posedge clk);
    if (enc_out_halves != 2 * enc_total || enc_in_halves != 2 * enc_total) begin
      $fatal(1, "tb_fec: encoder handed on %0d of %0d halves", enc_out_halves, 2 * enc_total);
    end
    if (dec_out_flits != dec_total || dec_in_flits != dec_total) begin
      $fatal(1, "tb_fec: decoder handed on %0d of %0d flits", dec_out_flits, dec_total);
    end
    if (chain_out_halves != 2 * chain_total || chain_in_flits != chain_total) begin
      $fatal(1, "tb_fec: chain handed on %0d of %0d halves", chain_out_halves, 2 * chain_total);
    end
  endtask

  // Forget flits lost in the reset
  task automatic clear_scoreboards();
    enc_in_halves    = 0;
    enc_out_halves   = 0;
    dec_in_flits     = 0;
    dec_out_flits    = 0;
    dec_out_halves   = 0;
    chain_in_flits   = 0;
    chain_out_halves = 0;
    enc_time_q.delete();
    dec_time_q.delete();
    chain_time_q.delete();
  endtask

  initial begin
    int handle;
    cycle           = 0;
    in_reset_phase  = 1'b0;
    rst_n           = 1'b0;
    enc_half        = '0;
    dec_half        = '0;
    dec_stray       = 1'b0;
    dec_flag_only   = 1'b0;
    chain_half      = '0;

    if (!$value$plusargs("vectors=%s", vector_dir)) begin
      $fatal(1, "tb_fec: no +vectors=DIR given");
    end
    handle = $fopen({vector_dir, "/counts.txt"}, "r");
    if (handle == 0) begin
      $fatal(1, "tb_fec: cannot open %s/counts.txt", vector_dir);
    end
    if ($fscanf(handle, "%d %d %d", enc_count, dec_count, chain_count) != 3) begin
      $fatal(1, "tb_fec: cannot parse counts.txt");
    end
    $fclose(handle);
    if (enc_count <= 0 || dec_count <= 0 || chain_count <= 0 || enc_count > MaxVectors
        || dec_count > MaxVectors || chain_count > MaxVectors) begin
      $fatal(1, "tb_fec: bad vector counts %0d %0d %0d", enc_count, dec_count, chain_count);
    end
    load("enc_in.hex", enc_in, enc_count);
    load("enc_exp.hex", enc_exp, enc_count);
    load("dec_in.hex", dec_in, dec_count);
    load("dec_exp.hex", dec_exp, dec_count);
    load("chain_in.hex", chain_in, chain_count);
    load("chain_err.hex", chain_err, chain_count);
    load("chain_exp.hex", chain_exp, chain_count);

    // Reset from a random state
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    $display("tb_fec: reset released at cycle %0d", cycle);

    fork
      drive_enc(enc_count);
      drive_dec(dec_count);
      drive_chain(chain_count);
    join
    check_totals(enc_count, dec_count, chain_count);
    $display("tb_fec: decoder flits clean %0d, single %0d, spread %0d, burst %0d, %s %0d, %s %0d",
             kind_count[0], kind_count[1], kind_count[2], kind_count[3], "double", kind_count[4],
             "flag-only", kind_count[5]);
    $display("tb_fec: double errors flagged uncorrectable %0d, miscorrected as reedsolo %0d",
             double_uncorrectable, double_miscorrected);
    $display("tb_fec: decoder corrected %0d and flagged %0d flits, encoder %0d, chain %0d",
             dec_corrected_flits, dec_uncorrectable_flits, enc_count, chain_count);

    // Reset in mid-flit, then a lone second half in the first cycle after it
    @(posedge clk);
    enc_half   <= '{valid: 1'b1, second: 1'b0, data: half_of(enc_in[0], 1'b0)};
    dec_half   <= '{valid: 1'b1, second: 1'b0, data: half_of(dec_in[0], 1'b0)};
    chain_half <= '{valid: 1'b1, second: 1'b0, data: half_of(chain_in[0], 1'b0)};
    @(posedge clk);
    enc_half   <= '{valid: 1'b1, second: 1'b1, data: half_of(enc_in[0], 1'b1)};
    dec_half   <= '0;
    chain_half <= '{valid: 1'b1, second: 1'b1, data: half_of(chain_in[0], 1'b1)};
    @(posedge clk);
    enc_half   <= '0;
    chain_half <= '0;
    rst_n      <= 1'b0;
    in_reset_phase = 1'b1;
    repeat (3) @(posedge clk);
    clear_scoreboards();
    rst_n <= 1'b1;
    @(posedge clk);
    dec_half  <= '{valid: 1'b1, second: 1'b1, data: half_of(dec_in[0], 1'b1)};
    dec_stray <= 1'b1;
    $display("tb_fec: reset in mid-traffic, restarting at cycle %0d", cycle);
    fork
      drive_enc(ResetFlits);
      drive_dec(ResetFlits);
      drive_chain(ResetFlits);
    join
    check_totals(ResetFlits, ResetFlits, ResetFlits);
    $display("tb_fec: %0d flits per stream after reset", ResetFlits);
    $display("PASS tb_fec");
    $finish;
  end

endmodule
