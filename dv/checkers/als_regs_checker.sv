// AXI4-Lite slave and table bus rules of als_regs
`include "als_checker_arm.svh"

module als_regs_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         s_axil_awvalid,
    input logic         s_axil_awready,
    input logic         s_axil_wvalid,
    input logic         s_axil_wready,
    input logic [  1:0] s_axil_bresp,
    input logic         s_axil_bvalid,
    input logic         s_axil_bready,
    input logic         s_axil_arvalid,
    input logic         s_axil_arready,
    input logic [ 31:0] s_axil_rdata,
    input logic [  1:0] s_axil_rresp,
    input logic         s_axil_rvalid,
    input logic         s_axil_rready,
    input logic         sys_ready,
    input logic         table_req_valid,
    input logic [  2:0] table_req_target,
    input logic [  2:0] table_req_op,
    input logic [ 15:0] table_req_addr,
    input logic [127:0] table_req_wdata,
    input logic         table_busy,
    input logic         counter_command_valid,
    input logic         counter_command_done,
    input logic         counter_clear_done,
    input logic         sync_reg_rd_valid,
    input logic         sync_reg_wr_valid
);

  // A counter read ends within this many cycles (CNT_READ_BOUND)
  localparam int COUNTER_READ_BOUND = 12;
  localparam logic [2:0] OP_READ = 3'd0;
  localparam logic [2:0] OP_WRITE = 3'd1;

  `ALS_ARM(clk, rst_n)

  // Nothing accepted or answered in reset
  // Flops take their reset value by the first edge in reset; the counter
  // starts at zero so the first edge of the run is never checked
  logic [1:0] reset_edges = 2'd0;
  wire reset_seen = (reset_edges != 2'd0);
  always @(posedge clk) begin
    if (rst_n) begin
      reset_edges <= 2'd0;
    end else if (reset_edges != 2'd3) begin
      reset_edges <= reset_edges + 2'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n && reset_seen) begin
      assert (!s_axil_awready && !s_axil_wready && !s_axil_arready)
      else $error("AXI4-Lite ready in reset");
      assert (!s_axil_bvalid && !s_axil_rvalid)
      else $error("AXI4-Lite response in reset");
    end
  end

  // Responses hold until taken
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("write response dropped or changed before bready");

  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("read response dropped or changed before rready");

  // Address and data are taken together, one write and one read at a time
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) s_axil_awready == s_axil_wready)
  else $error("awready and wready differ");

  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      s_axil_awready && s_axil_awvalid |-> s_axil_wvalid && !s_axil_bvalid)
  else $error("write accepted without data or with a response pending");

  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      s_axil_arready && s_axil_arvalid |-> !s_axil_rvalid)
  else $error("read accepted with a response pending");

  // sys_ready never falls outside reset
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) sys_ready |=> sys_ready)
  else $error("sys_ready fell");

  // Table request: one-cycle pulse, fields stable while the command runs
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) table_req_valid |=> !table_req_valid)
  else $error("table_req_valid longer than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) table_busy && $past(
      table_busy
  ) |-> $stable(
      table_req_target
  ) && $stable(
      table_req_op
  ) && $stable(
      table_req_addr
  ) && $stable(
      table_req_wdata
  ))
  else $error("table request changed while busy");

  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) table_req_valid |-> table_busy)
  else $error("table request without a busy command");

  // Counter reads are bounded. The command starts a cycle after the GO edge
  // and BUSY falls a cycle after its end, so it must end while the count is
  // below CNT_READ_BOUND.
  logic [7:0] counter_cycles;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_cycles <= 8'd0;
    end else if (counter_command_valid) begin
      counter_cycles <= 8'd1;
    end else if (counter_command_done) begin
      counter_cycles <= 8'd0;
    end else if ((counter_cycles != 8'd0) && (counter_cycles != 8'hFF)) begin
      counter_cycles <= counter_cycles + 8'd1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      (counter_cycles != 8'd0) && (table_req_op == OP_READ) |-> counter_cycles < COUNTER_READ_BOUND)
  else $error("counter read not served within its bound");

  // The counter read bound assumes one counter command at a time, only once
  // the banks are clear. Its number is held from the cycle before the
  // command, and its operation, written by GO itself, from the command on.
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      counter_command_valid |-> counter_clear_done && counter_cycles == 8'd0 && $stable(
      table_req_addr
  ))
  else $error("counter command while the banks clear, another command runs or its number changes");

  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      counter_cycles != 8'd0 |-> $stable(
      table_req_addr
  ) && $stable(
      table_req_op
  ))
  else $error("counter number or operation changed while its command runs");

  // Only reads and writes reach the counter engine; the table unit ends any
  // other counter operation itself
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      counter_command_valid |-> (table_req_op == OP_READ) || (table_req_op == OP_WRITE))
  else $error("counter command with an operation other than READ or WRITE");

  // Synchronization register accesses are one cycle wide and one per access.
  // The access strobes are decoded from the AXI4-Lite inputs without a
  // register. The core reset rises at a clock edge, and at that edge they
  // still show an access offered while the block was in reset, so they are
  // checked from the next edge on.
  logic running;
  always @(posedge clk or negedge rst_n)
    if (!rst_n) running <= 1'b0;
    else running <= 1'b1;

  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n || !running)
      sync_reg_rd_valid |=> !sync_reg_rd_valid)
  else $error("sync_reg_rd_valid longer than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n || !running)
      sync_reg_rd_valid |=> s_axil_arready && s_axil_arvalid)
  else $error("synchronization read issued without the read that follows");

  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n || !running)
      sync_reg_wr_valid |-> s_axil_awready && s_axil_awvalid && s_axil_wvalid)
  else $error("synchronization write outside a write transfer");

endmodule

bind als_regs als_regs_checker u_als_regs_checker (.*);
