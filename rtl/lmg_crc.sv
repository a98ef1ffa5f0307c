// CRC-64 generator and checker

module lmg_crc
  import lmg_pkg::*;
#(
    parameter bit Check = 1'b0
) (
    input  logic         clk,
    input  logic         rst_n,
    input  lmg_half_t    in_half,
    /* verilator lint_off UNUSEDSIGNAL */
    // Read by the checker only
    input  logic         in_bad,
    /* verilator lint_on UNUSEDSIGNAL */
    output lmg_half_t    out_half,
    output lmg_rx_flit_t out_flit,
    output lmg_rx_ctl_t  out_ctl,
    output logic         crc_error
);

  localparam int unsigned CrcBits = CrcBytes * 8;
  localparam int unsigned IndexBits = $clog2(CrcBits);
  localparam int unsigned GroupBits = 256;
  localparam int unsigned NumGroups = HalfBits / GroupBits;
  localparam int unsigned TailBits = (CrcOffset - HalfBytes) * 8;
  localparam int unsigned LeadBits = HalfBits - TailBits;
  localparam int unsigned CrcLsb = TailBits;

  // ECMA-182 polynomial, bit-reversed for the reflected register
  localparam logic [CrcBits-1:0] Poly = 64'hC96C_5795_D787_0F42;
  localparam logic [CrcBits-1:0] Init = '1;
  localparam logic [CrcBits-1:0] XorOut = '1;

  // Row of the block matrix for one register bit. Bit p of the row tells
  // whether block bit p, followed by the rest of a 1,024-bit block, reaches
  // that register bit. Loading the register with a start value acts like
  // the same value XORed into the first 64 bits of the block.
  function automatic logic [HalfBits-1:0] crc_row(input logic [IndexBits-1:0] bit_index);
    logic [ CrcBits-1:0] column;
    logic [HalfBits-1:0] row;
    column = Poly;
    for (int position = HalfBits - 1; position >= 0; position--) begin
      row[position] = column[bit_index];
      column = (column >> 1) ^ (column[0] ? Poly : '0);
    end
    return row;
  endfunction

  logic [ HalfBits-1:0]              aligned;
  logic [NumGroups-1:0][CrcBits-1:0] partial;
  logic [  CrcBits-1:0]              seed_term;
  logic [  CrcBits-1:0]              carry_term;
  logic [  CrcBits-1:0]              block_term;
  logic [  CrcBits-1:0]              next_state;
  logic [  CrcBits-1:0]              crc_value;
  logic [  CrcBits-1:0]              state;

  logic                              s1_valid;
  logic                              s1_second;
  logic [ HalfBits-1:0]              s1_data;
  logic [NumGroups-1:0][CrcBits-1:0] s1_partial;

  // Place the 896 covered bits of half 1 at the end of the block
  assign aligned = in_half.second ? {in_half.data[TailBits-1:0], {LeadBits{1'b0}}} : in_half.data;

  // Block matrix, split into group terms and start-value terms
  for (genvar j = 0; j < CrcBits; j++) begin : g_bit
    localparam logic [HalfBits-1:0] Row = crc_row(IndexBits'(j));

    for (genvar g = 0; g < NumGroups; g++) begin : g_group
      assign partial[g][j] = ^(aligned[g*GroupBits+:GroupBits] & Row[g*GroupBits+:GroupBits]);
    end

    assign seed_term[j]  = ^(Init & Row[CrcBits-1:0]);
    assign carry_term[j] = ^(state & Row[LeadBits+:CrcBits]);
  end

  // Stage 1, group terms
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid  <= 1'b0;
      s1_second <= 1'b0;
    end else begin
      s1_valid <= in_half.valid;
      if (in_half.valid) s1_second <= in_half.second;
    end
  end

  always_ff @(posedge clk) begin
    if (in_half.valid) begin
      s1_data    <= in_half.data;
      s1_partial <= partial;
    end
  end

  // Stage 2, fold the groups into the carried state
  always_comb begin
    block_term = '0;
    for (int g = 0; g < NumGroups; g++) begin
      block_term ^= s1_partial[g];
    end
  end

  assign next_state = (s1_second ? carry_term : seed_term) ^ block_term;
  assign crc_value  = next_state ^ XorOut;

  always_ff @(posedge clk) begin
    if (s1_valid && !s1_second) begin
      state <= next_state;
    end
  end

  if (Check) begin : g_check
    logic                have_first;
    logic [HalfBits-1:0] first_data;
    logic                s1_bad;
    logic                s2_valid;
    logic                s2_bad;
    logic [ CrcBits-1:0] s2_crc;
    logic [HalfBits-1:0] s2_data;
    logic                crc_match;
    logic                flit_valid;
    logic                flit_good;
    logic [FlitBits-1:0] flit_data;
    logic                ctl_valid;
    logic                error_pulse;

    // Take the FEC flag with the second half
    always_ff @(posedge clk) begin
      if (in_half.valid && in_half.second) begin
        s1_bad <= in_bad;
      end
    end

    // Keep half 0 until its flit leaves. A second half without a first
    // half is dropped.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        have_first <= 1'b0;
      end else if (s1_valid) begin
        have_first <= !s1_second;
      end
    end

    always_ff @(posedge clk) begin
      if (s1_valid && !s1_second) begin
        first_data <= s1_data;
      end
    end

    // Stage 2, final CRC of the flit
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        s2_valid <= 1'b0;
      end else begin
        s2_valid <= s1_valid && s1_second && have_first;
      end
    end

    always_ff @(posedge clk) begin
      if (s1_valid && s1_second) begin
        s2_bad  <= s1_bad;
        s2_crc  <= crc_value;
        s2_data <= s1_data;
      end
    end

    // Stage 3, compare and hand on the whole flit
    assign crc_match = s2_crc == s2_data[CrcLsb+:CrcBits];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        flit_valid  <= 1'b0;
        flit_good   <= 1'b0;
        ctl_valid   <= 1'b0;
        error_pulse <= 1'b0;
      end else begin
        flit_valid  <= s2_valid;
        flit_good   <= s2_valid && crc_match && !s2_bad;
        ctl_valid   <= s2_valid && crc_match && !s2_bad;
        error_pulse <= s2_valid && !crc_match && !s2_bad;
      end
    end

    // Half 0 is read here before the next flit can replace it
    always_ff @(posedge clk) begin
      if (s2_valid) begin
        flit_data <= {s2_data, first_data};
      end
    end

    assign out_flit  = '{valid: flit_valid, good: flit_good, data: flit_data};
    assign out_ctl   = '{valid: ctl_valid, header: flit_header(flit_data)};
    assign crc_error = error_pulse;
    assign out_half  = '0;
  end else begin : g_generate
    logic                out_valid;
    logic                out_second;
    logic [HalfBits-1:0] out_data;

    // Stage 2, insert the CRC into half 1
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_valid  <= 1'b0;
        out_second <= 1'b0;
      end else begin
        out_valid <= s1_valid;
        if (s1_valid) out_second <= s1_second;
      end
    end

    always_ff @(posedge clk) begin
      if (s1_valid) begin
        out_data   <= s1_data;
        if (s1_second) begin
          out_data[CrcLsb+:CrcBits] <= crc_value;
        end
      end
    end

    assign out_half  = '{valid: out_valid, second: out_second, data: out_data};
    assign out_flit  = '0;
    assign out_ctl   = '0;
    assign crc_error = 1'b0;
  end

`ifndef SYNTHESIS
  if (Check) begin : g_check_assert
    ctl_only_good :
    assert property (@(posedge clk) disable iff (!rst_n)
      out_ctl.valid |-> out_flit.valid && out_flit.good)
    else $error("lmg_crc: header handed on for a flit that is not good");

    error_not_good :
    assert property (@(posedge clk) disable iff (!rst_n)
      crc_error |-> out_flit.valid && !out_flit.good)
    else $error("lmg_crc: CRC error on a good flit");

    good_with_valid :
    assert property (@(posedge clk) disable iff (!rst_n) out_flit.good |-> out_flit.valid)
    else $error("lmg_crc: good without valid");
  end else begin : g_generate_assert
    halves_in :
    assert property (@(posedge clk) disable iff (!rst_n)
      in_half.valid && !in_half.second |=> in_half.valid && in_half.second)
    else $error("lmg_crc: transmit halves not back to back");

    halves_out :
    assert property (@(posedge clk) disable iff (!rst_n)
      out_half.valid && !out_half.second |=> out_half.valid && out_half.second)
    else $error("lmg_crc: output halves not back to back");
  end
`endif

endmodule
