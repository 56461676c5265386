// AXI4-Lite slave and table bus rules of als_regs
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
    input logic         tbl_req_valid,
    input logic [  2:0] tbl_req_target,
    input logic [  2:0] tbl_req_op,
    input logic [ 15:0] tbl_req_addr,
    input logic [127:0] tbl_req_wdata,
    input logic         tbl_busy
);

  // Properties hold once a reset has been seen, because some simulators
  // start registers at random values before the first reset
  logic armed_rst_n = 1'b0;
  always @(posedge clk) if (!rst_n) armed_rst_n <= 1'b1;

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
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) tbl_req_valid |=> !tbl_req_valid)
  else $error("tbl_req_valid longer than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) tbl_busy && $past(
      tbl_busy
  ) |-> $stable(
      tbl_req_target
  ) && $stable(
      tbl_req_op
  ) && $stable(
      tbl_req_addr
  ) && $stable(
      tbl_req_wdata
  ))
  else $error("table request changed while busy");

  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) tbl_req_valid |-> tbl_busy)
  else $error("table request without a busy command");

endmodule

bind als_regs als_regs_checker u_als_regs_checker (.*);
