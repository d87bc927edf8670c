module mcs_irq
  import mcs_pkg::*;
(
  input  logic               clk_i,
  input  logic               rst_ni,
  input  logic [        7:0] coalesce_count_i,
  input  logic [       23:0] coalesce_timeout_i,
  input  logic [IrqBits-1:0] irq_enable_i,
  input  logic [IrqBits-1:0] irq_clear_i,
  input  logic               completion_i,
  input  logic               fatal_i,
  input  logic               qlog_drop_i,
  output logic [IrqBits-1:0] irq_status_o,
  output logic               irq_o
);

  logic [IrqBits-1:0] status_q;
  logic [IrqBits-1:0] set_mask;
  logic [7:0] pending_q;
  logic [7:0] pending_next;
  logic [23:0] elapsed_q;
  logic count_reached;
  logic timeout_reached;
  logic completion_set;

  // completion coalescing
  assign pending_next = pending_q + 8'(completion_i);
  assign count_reached = completion_i && (coalesce_count_i <= 8'd1 || pending_next >= coalesce_count_i);
  assign timeout_reached = (pending_q != '0) && (coalesce_timeout_i != '0)
      && (elapsed_q + 24'd1 >= coalesce_timeout_i);
  assign completion_set = count_reached || timeout_reached;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      elapsed_q <= '0;
    end else if (completion_set) begin
      pending_q <= '0;
      elapsed_q <= '0;
    end else begin
      pending_q <= pending_next;
      if (pending_q != '0) begin
        elapsed_q <= elapsed_q + 24'd1;
      end
    end
  end

  // status bits, a hardware set wins over a clear in the same cycle
  always_comb begin
    set_mask = '0;
    set_mask[IrqCompletionBit] = completion_set;
    set_mask[IrqFatalBit] = fatal_i;
    set_mask[IrqQlogDropBit] = qlog_drop_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else begin
      status_q <= (status_q & ~irq_clear_i) | set_mask;
    end
  end

  assign irq_status_o = status_q;
  assign irq_o = |(status_q & irq_enable_i);

  // coalescing checks
  timer_only_while_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q == '0 |-> elapsed_q == '0);

  set_clears_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    completion_set |=> pending_q == '0 && status_q[IrqCompletionBit]);

endmodule
