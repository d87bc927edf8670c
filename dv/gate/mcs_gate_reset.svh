// included by every gate-level testbench after its imports; the testbench
// gives the unit name in Unit and the output checks in check_outputs()

logic clk;
// the units also sample the reset in their assertions
/* verilator lint_off SYNCASYNCNET */
logic rst_n;
/* verilator lint_on SYNCASYNCNET */
logic in_reset;

initial clk = 1'b0;
always #5 clk = !clk;

// the first edge in reset is not checked, because the flops only clear
// once the reset is seen
initial begin
  rst_n = 1'b0;
  in_reset = 1'b1;
  repeat (2) @(posedge clk);
  repeat (ResetCycles) begin
    @(negedge clk);
    check_outputs();
  end
  rst_n = 1'b1;
  in_reset = 1'b0;
  repeat (RunCycles) begin
    @(negedge clk);
    check_outputs();
  end
  report(Unit);
  $finish;
end
