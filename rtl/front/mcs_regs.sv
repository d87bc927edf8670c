module mcs_regs
  import mcs_pkg::*;
#(
  parameter type axil_req_t = mcs_pkg::axil_req_t,
  parameter type axil_rsp_t = mcs_pkg::axil_rsp_t
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  axil_req_t                       s_axil_req_i,
  output axil_rsp_t                       s_axil_rsp_o,
  output reg_cfg_t                        cfg_o,
  output logic      [   RingPtrWidth-1:0] sq_tail_o,
  output logic      [   RingPtrWidth-1:0] cq_head_o,
  output logic      [        IrqBits-1:0] irq_enable_o,
  output logic      [        IrqBits-1:0] irq_clear_o,
  output logic                            abort_write_o,
  output logic      [ RingIndexWidth-1:0] abort_index_o,
  input  logic                            busy_i,
  input  logic                            mem_timeout_i,
  input  logic                            cq_write_error_i,
  input  logic      [   RingPtrWidth-1:0] sq_head_i,
  input  logic      [   RingPtrWidth-1:0] cq_tail_i,
  input  logic      [               31:0] jobs_done_i,
  input  logic      [        IrqBits-1:0] irq_status_i,
  input  logic      [BigRingPtrWidth-1:0] result_tail_i,
  input  logic      [BigRingPtrWidth-1:0] qlog_tail_i,
  input  logic      [               31:0] qlog_drops_i
);

  localparam int unsigned SqBaseLowBits = 8;
  localparam int unsigned CqBaseLowBits = 6;
  localparam int unsigned RrBaseLowBits = 5;
  localparam int unsigned QlBaseLowBits = 4;
  localparam logic [31:0] WatchdogReset = 32'h0010_0000;
  localparam int unsigned AbortCommandBit = 31;

  // accept enable, low in reset and in the first cycle after it
  logic accept_q;

  // write channel holding registers
  logic aw_full_q;
  logic w_full_q;
  logic [LiteAddrWidth-1:0] write_addr_q;
  logic [LiteDataWidth-1:0] write_data_q;
  logic b_valid_q;
  logic write_en;

  // read channel, data muxed from the registered address
  logic ar_full_q;
  logic [LiteAddrWidth-1:0] read_addr_q;
  logic r_valid_q;
  logic [LiteDataWidth-1:0] r_data_q;
  logic [LiteDataWidth-1:0] read_data;
  logic ar_fire;

  // register file
  logic enable_q;
  logic [IrqBits-1:0] irq_enable_q;
  logic [7:0] coalesce_count_q;
  logic [23:0] coalesce_timeout_q;
  logic [31:0] watchdog_q;
  logic [AddrWidth-1:SqBaseLowBits] sq_base_q;
  logic [RingPtrWidth-1:0] sq_tail_q;
  logic [AddrWidth-1:CqBaseLowBits] cq_base_q;
  logic [RingPtrWidth-1:0] cq_head_q;
  logic [AddrWidth-1:RrBaseLowBits] rr_base_q;
  logic [BigRingIndexWidth-1:0] rr_size_q;
  logic [BigRingPtrWidth-1:0] rr_head_q;
  logic [AddrWidth-1:QlBaseLowBits] ql_base_q;
  logic [BigRingIndexWidth-1:0] ql_size_q;
  logic [BigRingPtrWidth-1:0] ql_head_q;
  logic [31:0] drops_offset_q;

  logic [AddrWidth-1:0] sq_base;
  logic [AddrWidth-1:0] cq_base;
  logic [AddrWidth-1:0] rr_base;
  logic [AddrWidth-1:0] ql_base;
  logic [RingPtrWidth-1:0] tail_ahead;
  logic [31:0] status_word;

  // write strobes and protection bits are ignored
  logic unused_request_bits;
  assign unused_request_bits = ^{s_axil_req_i.aw_prot, s_axil_req_i.w_strb, s_axil_req_i.ar_prot};

  assign sq_base = {sq_base_q, {SqBaseLowBits{1'b0}}};
  assign cq_base = {cq_base_q, {CqBaseLowBits{1'b0}}};
  assign rr_base = {rr_base_q, {RrBaseLowBits{1'b0}}};
  assign ql_base = {ql_base_q, {QlBaseLowBits{1'b0}}};

  // axi4-lite handshakes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_q <= 1'b0;
    end else begin
      accept_q <= 1'b1;
    end
  end

  assign s_axil_rsp_o.aw_ready = accept_q && !aw_full_q && !b_valid_q;
  assign s_axil_rsp_o.w_ready = accept_q && !w_full_q && !b_valid_q;
  assign s_axil_rsp_o.b_valid = b_valid_q;
  assign s_axil_rsp_o.b_resp = RespOkay;
  assign s_axil_rsp_o.ar_ready = accept_q && !ar_full_q && !r_valid_q;
  assign s_axil_rsp_o.r_valid = r_valid_q;
  assign s_axil_rsp_o.r_data = r_data_q;
  assign s_axil_rsp_o.r_resp = RespOkay;

  assign write_en = aw_full_q && w_full_q;
  assign ar_fire = s_axil_req_i.ar_valid && s_axil_rsp_o.ar_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_full_q <= 1'b0;
      w_full_q  <= 1'b0;
      b_valid_q <= 1'b0;
      ar_full_q <= 1'b0;
      r_valid_q <= 1'b0;
    end else begin
      if (s_axil_req_i.aw_valid && s_axil_rsp_o.aw_ready) begin
        aw_full_q <= 1'b1;
      end else if (write_en) begin
        aw_full_q <= 1'b0;
      end

      if (s_axil_req_i.w_valid && s_axil_rsp_o.w_ready) begin
        w_full_q <= 1'b1;
      end else if (write_en) begin
        w_full_q <= 1'b0;
      end

      if (write_en) begin
        b_valid_q <= 1'b1;
      end else if (s_axil_req_i.b_ready) begin
        b_valid_q <= 1'b0;
      end

      ar_full_q <= ar_fire;
      if (ar_full_q) begin
        r_valid_q <= 1'b1;
      end else if (s_axil_req_i.r_ready) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s_axil_req_i.aw_valid && s_axil_rsp_o.aw_ready) begin
      write_addr_q <= s_axil_req_i.aw_addr;
    end
    if (s_axil_req_i.w_valid && s_axil_rsp_o.w_ready) begin
      write_data_q <= s_axil_req_i.w_data;
    end
    if (ar_fire) begin
      read_addr_q <= s_axil_req_i.ar_addr;
    end
    if (ar_full_q) begin
      r_data_q <= read_data;
    end
  end

  // register writes
  assign tail_ahead = write_data_q[RingPtrWidth-1:0] - sq_head_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      irq_enable_q <= '0;
      coalesce_count_q <= '0;
      coalesce_timeout_q <= '0;
      watchdog_q <= WatchdogReset;
      sq_base_q <= '0;
      sq_tail_q <= '0;
      cq_base_q <= '0;
      cq_head_q <= '0;
      rr_base_q <= '0;
      rr_size_q <= '0;
      rr_head_q <= '0;
      ql_base_q <= '0;
      ql_size_q <= '0;
      ql_head_q <= '0;
      drops_offset_q <= '0;
    end else if (write_en) begin
      unique case (write_addr_q)
        RegCtrl: enable_q <= write_data_q[0];
        RegIrqEnable: irq_enable_q <= write_data_q[IrqBits-1:0];
        RegIrqCoalesce: begin
          coalesce_count_q   <= write_data_q[7:0];
          coalesce_timeout_q <= write_data_q[31:8];
        end
        RegWatchdog: watchdog_q <= write_data_q;
        RegSqBaseLo: if (!busy_i) sq_base_q[31:SqBaseLowBits] <= write_data_q[31:SqBaseLowBits];
        RegSqBaseHi: if (!busy_i) sq_base_q[63:32] <= write_data_q;
        RegSqTail: begin
          // a tail more than a full ring ahead of the head is dropped
          if (tail_ahead <= RingPtrWidth'(RingEntries)) begin
            sq_tail_q <= write_data_q[RingPtrWidth-1:0];
          end
        end
        RegCqBaseLo: if (!busy_i) cq_base_q[31:CqBaseLowBits] <= write_data_q[31:CqBaseLowBits];
        RegCqBaseHi: if (!busy_i) cq_base_q[63:32] <= write_data_q;
        RegCqHead: cq_head_q <= write_data_q[RingPtrWidth-1:0];
        RegRrBaseLo: if (!busy_i) rr_base_q[31:RrBaseLowBits] <= write_data_q[31:RrBaseLowBits];
        RegRrBaseHi: if (!busy_i) rr_base_q[63:32] <= write_data_q;
        RegRrSize: if (!busy_i) rr_size_q <= write_data_q[BigRingIndexWidth-1:0];
        RegRrHead: rr_head_q <= write_data_q[BigRingPtrWidth-1:0];
        RegQlBaseLo: if (!busy_i) ql_base_q[31:QlBaseLowBits] <= write_data_q[31:QlBaseLowBits];
        RegQlBaseHi: if (!busy_i) ql_base_q[63:32] <= write_data_q;
        RegQlSize: if (!busy_i) ql_size_q <= write_data_q[BigRingIndexWidth-1:0];
        RegQlHead: ql_head_q <= write_data_q[BigRingPtrWidth-1:0];
        // the drop count lags its event by a cycle, so a drop reported now stays counted
        RegQlDrops: drops_offset_q <= qlog_drops_i;
        default: ;
      endcase
    end
  end

  // side-effect writes
  always_comb begin
    irq_clear_o   = '0;
    abort_write_o = 1'b0;
    if (write_en && write_addr_q == RegIrqStatus) begin
      irq_clear_o = write_data_q[IrqBits-1:0];
    end
    if (write_en && write_addr_q == RegAbort) begin
      abort_write_o = write_data_q[AbortCommandBit];
    end
  end

  assign abort_index_o = write_data_q[RingIndexWidth-1:0];

  // read mux
  always_comb begin
    status_word = '0;
    status_word[StatusBusyBit] = busy_i;
    status_word[StatusMemTimeoutBit] = mem_timeout_i;
    status_word[StatusCqWriteErrorBit] = cq_write_error_i;
    status_word[StatusHaltedBit] = mem_timeout_i || cq_write_error_i;
  end

  always_comb begin
    read_data = '0;
    unique case (read_addr_q)
      RegId: read_data = IdValue;
      RegVersion: read_data = VersionValue;
      RegCtrl: read_data[0] = enable_q;
      RegStatus: read_data = status_word;
      RegIrqStatus: read_data[IrqBits-1:0] = irq_status_i;
      RegIrqEnable: read_data[IrqBits-1:0] = irq_enable_q;
      RegIrqCoalesce: read_data = {coalesce_timeout_q, coalesce_count_q};
      RegWatchdog: read_data = watchdog_q;
      RegSqBaseLo: read_data = sq_base[31:0];
      RegSqBaseHi: read_data = sq_base[63:32];
      RegSqTail: read_data[RingPtrWidth-1:0] = sq_tail_q;
      RegSqHead: read_data[RingPtrWidth-1:0] = sq_head_i;
      RegCqBaseLo: read_data = cq_base[31:0];
      RegCqBaseHi: read_data = cq_base[63:32];
      RegCqHead: read_data[RingPtrWidth-1:0] = cq_head_q;
      RegCqTail: read_data[RingPtrWidth-1:0] = cq_tail_i;
      RegRrBaseLo: read_data = rr_base[31:0];
      RegRrBaseHi: read_data = rr_base[63:32];
      RegRrSize: read_data[BigRingIndexWidth-1:0] = rr_size_q;
      RegRrHead: read_data[BigRingPtrWidth-1:0] = rr_head_q;
      RegRrTail: read_data[BigRingPtrWidth-1:0] = result_tail_i;
      RegQlBaseLo: read_data = ql_base[31:0];
      RegQlBaseHi: read_data = ql_base[63:32];
      RegQlSize: read_data[BigRingIndexWidth-1:0] = ql_size_q;
      RegQlHead: read_data[BigRingPtrWidth-1:0] = ql_head_q;
      RegQlTail: read_data[BigRingPtrWidth-1:0] = qlog_tail_i;
      RegQlDrops: read_data = qlog_drops_i - drops_offset_q;
      RegJobsDone: read_data = jobs_done_i;
      default: ;
    endcase
  end

  // register settings for the units
  assign cfg_o = '{
      enable: enable_q,
      sq_base: sq_base,
      cq_base: cq_base,
      result_base: rr_base,
      result_size: rr_size_q,
      result_head: rr_head_q,
      qlog_base: ql_base,
      qlog_size: ql_size_q,
      qlog_head: ql_head_q,
      watchdog_limit: watchdog_q,
      coalesce_count: coalesce_count_q,
      coalesce_timeout: coalesce_timeout_q
    };

  assign sq_tail_o = sq_tail_q;
  assign cq_head_o = cq_head_q;
  assign irq_enable_o = irq_enable_q;

  // bus protocol checks
  b_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_valid_q && !s_axil_req_i.b_ready |=> b_valid_q);

  one_read_at_a_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_full_q |-> !r_valid_q);

  r_data_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_valid_q && !s_axil_req_i.r_ready |=> r_valid_q && $stable(
    r_data_q
  ));

  one_write_at_a_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_en |=> !aw_full_q && !w_full_q && b_valid_q);

  no_accept_after_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !accept_q |-> !s_axil_rsp_o.aw_ready && !s_axil_rsp_o.w_ready && !s_axil_rsp_o.ar_ready);

endmodule
