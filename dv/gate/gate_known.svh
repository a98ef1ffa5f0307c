// Common part of the gate-level testbenches

  // Clock and cycle count
  initial clk = 1'b0;
  always #5 clk = ~clk;

  integer cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  integer errors = 0;

  // Report one error
  task automatic fail(input string message);
    errors = errors + 1;
    $display("%s: ERROR cycle %0d: %s", TestName, cycle, message);
  endtask

  // Known-value check of control outputs
  localparam int MaxControls = 32;

  string  control_name[MaxControls];
  integer control_unknown[MaxControls];
  integer control_first[MaxControls];
  integer control_last[MaxControls];
  integer controls = 0;
  integer unknown_total = 0;

  // Record one output in one cycle, unknown if any bit is X or Z
  task automatic check_known(input integer index, input string name, input logic unknown,
                             input integer now);
    if (index >= controls) begin
      controls = index + 1;
      control_name[index] = name;
      control_unknown[index] = 0;
    end
    if (unknown) begin
      if (control_unknown[index] == 0) begin
        control_first[index] = now;
        $display("%s: ERROR cycle %0d: %s is X or Z", TestName, now, name);
      end
      control_unknown[index] = control_unknown[index] + 1;
      control_last[index] = now;
      unknown_total = unknown_total + 1;
    end
  endtask

  // Print one line per output
  task automatic report_known();
    integer index;
    for (index = 0; index < controls; index = index + 1) begin
      if (control_unknown[index] == 0)
        $display("%s: %-24s known in every cycle", TestName, control_name[index]);
      else
        $display("%s: %-24s ERROR X or Z in %0d cycles, cycles %0d to %0d", TestName,
                 control_name[index],
                 control_unknown[index], control_first[index], control_last[index]);
    end
  endtask

  // Print the verdict and end the run
  task automatic finish_test();
    report_known();
    if (errors == 0 && unknown_total == 0) begin
      $display("PASS %s", TestName);
    end else begin
      $display("%s: %0d errors, %0d unknown outputs", TestName, errors, unknown_total);
      $display("FAIL %s", TestName);
    end
    $finish;
  endtask
