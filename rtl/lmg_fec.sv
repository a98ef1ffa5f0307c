// Interleaved RS(64,62) encoder and decoder

module lmg_fec
  import lmg_pkg::*;
#(
    parameter bit Decode = 1'b0
) (
    input  logic      clk,
    input  logic      rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Read by the decoder only
    input  logic      flag_only,
    /* verilator lint_on UNUSEDSIGNAL */
    input  lmg_half_t in_half,
    output lmg_half_t out_half,
    output logic      out_uncorrectable,
    output logic      out_corrected
);

  localparam int unsigned SymbolBits = 8;
  localparam int unsigned CodeSymbols = 64;
  localparam int unsigned HalfSymbols = HalfBytes / NumCodewords;
  localparam int unsigned PositionBits = $clog2(CodeSymbols);
  localparam int unsigned BitIndexBits = $clog2(SymbolBits);
  localparam int unsigned FieldSize = 1 << SymbolBits;
  localparam int unsigned ParityLsb = (ParityOffset - HalfBytes) * 8;
  localparam int unsigned LowParityLsb = ParityLsb + NumCodewords * SymbolBits;

  // Field polynomial x^8 + x^4 + x^3 + x^2 + 1 without its top term
  localparam logic [SymbolBits-1:0] FieldPoly = 8'h1D;

  typedef logic [SymbolBits-1:0] symbol_t;
  typedef symbol_t [HalfSymbols-1:0] weights_t;

  // Remainder high * x + low, or the parity pair of one codeword
  typedef struct packed {
    symbol_t high;
    symbol_t low;
  } remainder_t;

  // Syndromes at alpha^1 and alpha^0
  typedef struct packed {
    symbol_t one;
    symbol_t zero;
  } syndrome_t;

  // GF(2^8) arithmetic in the polynomial basis, as in "Cryptographic
  // Implementations for FPGA", section 2.1: addition is XOR and a product
  // is reduced modulo the field polynomial. Every multiplier here has one
  // constant operand, so each takes the parallel form of section 2.1.2.
  function automatic symbol_t xtime(input symbol_t value);
    return {value[SymbolBits-2:0], 1'b0} ^ (value[SymbolBits-1] ? FieldPoly : '0);
  endfunction

  function automatic symbol_t gf_scale(input symbol_t value, input symbol_t factor);
    symbol_t product;
    symbol_t term;
    product = '0;
    term = factor;
    for (int b = 0; b < SymbolBits; b++) begin
      product ^= term & {SymbolBits{value[b]}};
      term = xtime(term);
    end
    return product;
  endfunction

  function automatic symbol_t alpha_power(input int unsigned exponent);
    symbol_t value;
    value = 8'd1;
    for (int unsigned e = 0; e < exponent; e++) begin
      value = xtime(value);
    end
    return value;
  endfunction

  // x^n modulo g(x) = x^2 + 3x + 2, stepped with x^2 = 3x + 2
  function automatic remainder_t x_power(input int unsigned exponent);
    remainder_t value;
    symbol_t    high;
    value = '{high: 8'd0, low: 8'd1};
    for (int unsigned e = 0; e < exponent; e++) begin
      high = xtime(value.high) ^ value.high ^ value.low;
      value.low = xtime(value.high);
      value.high = high;
    end
    return value;
  endfunction

  // Weights of the symbols of one half, symbol t at x^(31 - t)
  function automatic weights_t syndrome_weights(input bit root_one);
    weights_t weights;
    for (int unsigned t = 0; t < HalfSymbols; t++) begin
      weights[t] = root_one ? alpha_power(HalfSymbols - 1 - t) : 8'd1;
    end
    return weights;
  endfunction

  function automatic weights_t parity_weights(input bit high);
    weights_t   weights;
    remainder_t value;
    for (int unsigned t = 0; t < HalfSymbols; t++) begin
      value = x_power(HalfSymbols - 1 - t);
      weights[t] = high ? value.high : value.low;
    end
    return weights;
  endfunction

  // Half bits that feed one result bit of sum(weight[t] * symbol[t]) over
  // the symbols of one codeword
  function automatic logic [HalfBits-1:0] symbol_mask(input int unsigned codeword,
                                                      input logic [BitIndexBits-1:0] bit_index,
                                                      input weights_t weights);
    logic    [HalfBits-1:0] mask;
    symbol_t                term;
    mask = '0;
    for (int unsigned t = 0; t < HalfSymbols; t++) begin
      term = weights[t];
      for (int unsigned b = 0; b < SymbolBits; b++) begin
        mask[(t*NumCodewords+codeword)*SymbolBits+b] = term[bit_index];
        term = xtime(term);
      end
    end
    return mask;
  endfunction

  function automatic logic [FieldSize-1:0][SymbolBits-1:0] log_table();
    logic    [FieldSize-1:0][SymbolBits-1:0] logarithm;
    symbol_t                                 power;
    logarithm = '0;
    power = 8'd1;
    for (int unsigned e = 0; e < FieldSize - 1; e++) begin
      logarithm[power] = SymbolBits'(e);
      power = xtime(power);
    end
    return logarithm;
  endfunction

  if (!Decode) begin : g_encode
    logic       [    HalfBits-1:0] message;
    remainder_t [NumCodewords-1:0] remainder;
    logic                          s1_valid;
    logic                          s1_second;
    logic       [    HalfBits-1:0] s1_data;
    remainder_t [NumCodewords-1:0] s1_remainder;
    remainder_t [NumCodewords-1:0] carry_next;
    remainder_t [NumCodewords-1:0] carry;
    logic                          out_valid;
    logic                          out_second;
    logic       [    HalfBits-1:0] out_data;

    localparam remainder_t Shift32 = x_power(HalfSymbols);
    localparam remainder_t Shift33 = x_power(HalfSymbols + 1);

    // Leave the parity bytes of half 1 out of the sum
    always_comb begin
      message = in_half.data;
      if (in_half.second) begin
        message[ParityLsb+:ParityBytes*SymbolBits] = '0;
      end
    end

    // Remainder of the half, as if it were the tail of the codeword
    for (genvar j = 0; j < NumCodewords; j++) begin : g_codeword
      for (genvar i = 0; i < SymbolBits; i++) begin : g_bit
        localparam logic [HalfBits-1:0] HighMask = symbol_mask(
            j, BitIndexBits'(i), parity_weights(1'b1)
        );
        localparam logic [HalfBits-1:0] LowMask = symbol_mask(
            j, BitIndexBits'(i), parity_weights(1'b0)
        );

        assign remainder[j].high[i] = ^(message & HighMask);
        assign remainder[j].low[i]  = ^(message & LowMask);
      end
    end

    // Stage 1, remainder of each half
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        s1_valid <= 1'b0;
      end else begin
        s1_valid <= in_half.valid;
      end
    end

    always_ff @(posedge clk) begin
      if (in_half.valid) begin
        s1_second    <= in_half.second;
        s1_data      <= in_half.data;
        s1_remainder <= remainder;
      end
    end

    // Stage 2, move the half 0 remainder up by x^32 and add half 1
    always_comb begin
      for (int j = 0; j < NumCodewords; j++) begin
        carry_next[j].high = gf_scale(s1_remainder[j].high, Shift33.high) ^
            gf_scale(s1_remainder[j].low, Shift32.high);
        carry_next[j].low = gf_scale(s1_remainder[j].high, Shift33.low) ^
            gf_scale(s1_remainder[j].low, Shift32.low);
      end
    end

    always_ff @(posedge clk) begin
      if (s1_valid && !s1_second) begin
        carry <= carry_next;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_valid  <= 1'b0;
        out_second <= 1'b0;
      end else begin
        out_valid <= s1_valid;
        if (s1_valid) begin
          out_second <= s1_second;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (s1_valid) begin
        out_data <= s1_data;
        if (s1_second) begin
          for (int j = 0; j < NumCodewords; j++) begin
            out_data[ParityLsb+j*SymbolBits+:SymbolBits] <= carry[j].high ^ s1_remainder[j].high;
            out_data[LowParityLsb+j*SymbolBits+:SymbolBits] <= carry[j].low ^ s1_remainder[j].low;
          end
        end
      end
    end

    assign out_half = '{valid: out_valid, second: out_second, data: out_data};
    assign out_uncorrectable = 1'b0;
    assign out_corrected = 1'b0;

  end else begin : g_decode
    localparam logic [FieldSize-1:0][SymbolBits-1:0] GfLog = log_table();
    localparam symbol_t Alpha32 = alpha_power(HalfSymbols);

    syndrome_t [NumCodewords-1:0]                  local_syndrome;
    syndrome_t [NumCodewords-1:0]                  first_syndrome;
    logic                                          hold_valid;
    logic      [    HalfBits-1:0]                  hold_data;
    syndrome_t [NumCodewords-1:0]                  hold_syndrome;

    logic                                          s1_valid;
    logic      [    FlitBits-1:0]                  s1_data;
    syndrome_t [NumCodewords-1:0]                  s1_syndrome;

    logic      [NumCodewords-1:0][ SymbolBits-1:0] distance;
    logic                                          s2_valid;
    logic      [    FlitBits-1:0]                  s2_data;
    logic      [NumCodewords-1:0][ SymbolBits-1:0] s2_distance;
    logic      [NumCodewords-1:0][ SymbolBits-1:0] s2_value;
    logic      [NumCodewords-1:0]                  s2_zero_one;
    logic      [NumCodewords-1:0]                  s2_zero_zero;

    logic      [NumCodewords-1:0]                  correctable;
    logic      [NumCodewords-1:0]                  uncorrectable;
    logic      [NumCodewords-1:0][CodeSymbols-1:0] select;
    logic                                          s3_valid;
    logic      [    FlitBits-1:0]                  s3_data;
    logic      [NumCodewords-1:0][ SymbolBits-1:0] s3_value;
    logic      [NumCodewords-1:0][CodeSymbols-1:0] s3_select;
    logic      [NumCodewords-1:0]                  s3_correctable;
    logic      [NumCodewords-1:0]                  s3_uncorrectable;

    logic                                          apply;
    logic      [    FlitBits-1:0]                  corrected;
    logic                                          pending;
    logic      [    HalfBits-1:0]                  pending_data;
    logic                                          pending_uncorrectable;
    logic                                          pending_corrected;
    logic                                          out_valid;
    logic                                          out_second;
    logic      [    HalfBits-1:0]                  out_data;
    logic                                          status_uncorrectable;
    logic                                          status_corrected;

    // Syndromes of the arriving half
    for (genvar j = 0; j < NumCodewords; j++) begin : g_codeword
      for (genvar i = 0; i < SymbolBits; i++) begin : g_bit
        localparam logic [HalfBits-1:0] OneMask = symbol_mask(
            j, BitIndexBits'(i), syndrome_weights(1'b1)
        );
        localparam logic [HalfBits-1:0] ZeroMask = symbol_mask(
            j, BitIndexBits'(i), syndrome_weights(1'b0)
        );

        assign local_syndrome[j].one[i]  = ^(in_half.data & OneMask);
        assign local_syndrome[j].zero[i] = ^(in_half.data & ZeroMask);
      end

      // Half 0 holds the symbols at x^63 down to x^32
      assign first_syndrome[j] = '{
              one: gf_scale(local_syndrome[j].one, Alpha32),
              zero: local_syndrome[j].zero
          };
    end

    // Hold half 0 until half 1 arrives. A second half without a first half
    // is dropped.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_valid <= 1'b0;
      end else if (in_half.valid) begin
        hold_valid <= !in_half.second;
      end
    end

    always_ff @(posedge clk) begin
      if (in_half.valid && !in_half.second) begin
        hold_data     <= in_half.data;
        hold_syndrome <= first_syndrome;
      end
    end

    // Stage 1, syndromes
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        s1_valid <= 1'b0;
      end else begin
        s1_valid <= in_half.valid && in_half.second && hold_valid;
      end
    end

    always_ff @(posedge clk) begin
      if (in_half.valid && in_half.second) begin
        s1_data     <= {in_half.data, hold_data};
        s1_syndrome <= local_syndrome ^ hold_syndrome;
      end
    end

    // Stage 2, locator: log(S1) - log(S0) modulo 255 is 63 - position
    always_comb begin
      for (int j = 0; j < NumCodewords; j++) begin
        symbol_t                log_one;
        symbol_t                log_zero;
        logic    [SymbolBits:0] difference;
        symbol_t                wrapped;
        log_one = GfLog[s1_syndrome[j].one];
        log_zero = GfLog[s1_syndrome[j].zero];
        difference = {1'b0, log_one} - {1'b0, log_zero};

        // Add 255 on a borrow, formed beside the subtraction as one - zero - 1
        wrapped = log_one + ~log_zero;
        distance[j] = difference[SymbolBits] ? wrapped : difference[SymbolBits-1:0];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        s2_valid <= 1'b0;
      end else begin
        s2_valid <= s1_valid;
      end
    end

    always_ff @(posedge clk) begin
      if (s1_valid) begin
        s2_data     <= s1_data;
        s2_distance <= distance;
        for (int j = 0; j < NumCodewords; j++) begin
          s2_value[j]     <= s1_syndrome[j].zero;
          s2_zero_one[j]  <= s1_syndrome[j].one == '0;
          s2_zero_zero[j] <= s1_syndrome[j].zero == '0;
        end
      end
    end

    // Stage 3, evaluation: the error value is S0, and a syndrome pair that
    // names no symbol of the shortened code is uncorrectable
    always_comb begin
      for (int j = 0; j < NumCodewords; j++) begin
        logic                    has_error;
        logic                    in_range;
        logic [PositionBits-1:0] position;
        has_error = !(s2_zero_one[j] && s2_zero_zero[j]);
        in_range = s2_distance[j] < SymbolBits'(CodeSymbols);
        position = ~s2_distance[j][PositionBits-1:0];
        correctable[j] = !flag_only && !s2_zero_one[j] && !s2_zero_zero[j] && in_range;
        uncorrectable[j] = has_error && !correctable[j];
        select[j] = correctable[j] ? CodeSymbols'(1) << position : '0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        s3_valid <= 1'b0;
      end else begin
        s3_valid <= s2_valid;
      end
    end

    always_ff @(posedge clk) begin
      if (s2_valid) begin
        s3_data          <= s2_data;
        s3_value         <= s2_value;
        s3_select        <= select;
        s3_correctable   <= correctable;
        s3_uncorrectable <= uncorrectable;
      end
    end

    // Stage 4, correction. A flit with any uncorrectable codeword is
    // handed on as received.
    assign apply = s3_uncorrectable == '0;

    always_comb begin
      corrected = s3_data;
      for (int k = 0; k < CodeSymbols; k++) begin
        for (int j = 0; j < NumCodewords; j++) begin
          corrected[(k*NumCodewords+j)*SymbolBits+:SymbolBits] ^=
            s3_value[j] & {SymbolBits{apply && s3_select[j][k]}};
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending              <= 1'b0;
        out_valid            <= 1'b0;
        out_second           <= 1'b0;
        status_uncorrectable <= 1'b0;
        status_corrected     <= 1'b0;
      end else begin
        pending              <= s3_valid;
        out_valid            <= s3_valid || pending;
        out_second           <= pending;
        status_uncorrectable <= pending && pending_uncorrectable;
        status_corrected     <= pending && pending_corrected;
      end
    end

    always_ff @(posedge clk) begin
      if (s3_valid) begin
        out_data              <= corrected[HalfBits-1:0];
        pending_data          <= corrected[FlitBits-1:HalfBits];
        pending_uncorrectable <= !apply;
        pending_corrected     <= apply && (s3_correctable != '0);
      end else if (pending) begin
        out_data <= pending_data;
      end
    end

    assign out_half = '{valid: out_valid, second: out_second, data: out_data};
    assign out_uncorrectable = status_uncorrectable;
    assign out_corrected = status_corrected;

  end

`ifndef SYNTHESIS
  if (Decode) begin : g_decode_assert
    no_overlap :
    assert property (@(posedge clk) disable iff (!rst_n) g_decode.s3_valid |-> !g_decode.pending)
    else $error("lmg_fec: corrected flits overlap");

    halves_out :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_half.valid && !out_half.second |=> out_half.valid && out_half.second)
    else $error("lmg_fec: decoder halves not back to back");

    status_with_second :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_uncorrectable || out_corrected |-> out_half.valid && out_half.second)
    else $error("lmg_fec: status without a second half");

    status_exclusive :
    assert property (@(posedge clk) disable iff (!rst_n) !(out_uncorrectable && out_corrected))
    else $error("lmg_fec: flit both corrected and uncorrectable");

    flag_only_no_fix :
    assert property (@(posedge clk) disable iff (!rst_n) flag_only |-> g_decode.correctable == '0)
    else $error("lmg_fec: correction in flag-only mode");
  end else begin : g_encode_assert
    halves_in :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_half.valid && !in_half.second |=> in_half.valid && in_half.second)
    else $error("lmg_fec: transmit halves not back to back");

    halves_out :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_half.valid && !out_half.second |=> out_half.valid && out_half.second)
    else $error("lmg_fec: encoder halves not back to back");
  end
`endif

endmodule
