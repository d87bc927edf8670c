package mcs_gate_pkg;

  localparam int unsigned ResetCycles = 8;
  localparam int unsigned RunCycles = 16;
  localparam int unsigned ReportLimit = 20;

  int unsigned checks = 0;
  int unsigned failures = 0;

  function automatic void check_known(string name, bit unknown, bit in_reset);
    checks++;
    if (unknown) begin
      failures++;
      if (failures <= ReportLimit) begin
        $display("%t: %s is unknown %s", $time, name, in_reset ? "in reset" : "after reset");
      end
    end
  endfunction

  function automatic void report(string unit);
    $display("%s: %0d checks, %0d failed", unit, checks, failures);
    if (failures != 0) begin
      $error("%s leaves reset with unknown control outputs", unit);
    end
  endfunction

endpackage
