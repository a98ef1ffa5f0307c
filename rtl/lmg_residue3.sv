// Modulo-3 residue

module lmg_residue3 #(
    parameter int unsigned Width = 32
) (
    input  logic [Width-1:0] value,
    output logic [      1:0] residue
);

  localparam int unsigned Digits = (Width + 1) / 2;
  localparam int unsigned PadWidth = 2 * Digits;
  localparam int unsigned Levels = (Digits > 1) ? $clog2(Digits) : 0;

  function automatic logic [1:0] mod3_sum(input logic [1:0] left, input logic [1:0] right);
    logic [2:0] total;
    total = {1'b0, left} + {1'b0, right};
    return (total >= 3'd3) ? 2'(total - 3'd3) : total[1:0];
  endfunction

  logic [PadWidth-1:0] padded;

  assign padded = PadWidth'(value);

  // Sum base-4 digits in a balanced tree, using 4 = 1 (mod 3)
  always_comb begin
    logic [1:0] digit[Digits];
    for (int unsigned i = 0; i < Digits; i++) begin
      digit[i] = (padded[2*i+:2] == 2'd3) ? 2'd0 : padded[2*i+:2];
    end
    for (int unsigned level = 0; level < Levels; level++) begin
      for (int unsigned i = 0; i < Digits; i += (2 << level)) begin
        if (i + (1 << level) < Digits) begin
          digit[i] = mod3_sum(digit[i], digit[i+(1<<level)]);
        end
      end
    end
    residue = digit[0];
  end

endmodule
