// AXI4-Stream and port FIFO rules of als_host
module als_host_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        sys_ready,
    input logic        s_axis_tvalid,
    input logic        s_axis_tready,
    input logic [63:0] m_axis_tdata,
    input logic [ 7:0] m_axis_tkeep,
    input logic        m_axis_tvalid,
    input logic        m_axis_tlast,
    input logic [15:0] m_axis_tuser,
    input logic        m_axis_tready,
    input logic        rxq_valid,
    input logic        rxq_ready,
    input logic [71:0] rxq_data,
    input logic        txq_ready
);

  // Properties hold once a reset has been seen, because some simulators
  // start registers at random values before the first reset
  logic armed_rst_n = 1'b0;
  always @(posedge clk) if (!rst_n) armed_rst_n <= 1'b1;

  localparam int RXB_HDR_BIT = 67;
  localparam int RXB_EOF_BIT = 68;

  // No transfer in reset or before sys_ready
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
      assert (!s_axis_tready && !txq_ready && !rxq_valid && !m_axis_tvalid)
      else $error("host port active in reset");
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) !sys_ready |=> !s_axis_tready)
  else $error("s_axis_tready before sys_ready");

  // Valid holds with stable data until the transfer
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tkeep
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tuser
  ))
  else $error("m_axis beat dropped or changed before tready");

  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      rxq_valid && !rxq_ready |=> rxq_valid && $stable(
      rxq_data
  ))
  else $error("receive beat dropped or changed before rxq_ready");

  // Every frame on the receive side starts with one header beat
  logic rx_in_frame;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_in_frame <= 1'b0;
    end else if (rxq_valid && rxq_ready) begin
      assert (rxq_data[RXB_HDR_BIT] == !rx_in_frame)
      else $error("header beat out of place");
      if (rxq_data[RXB_HDR_BIT]) begin
        rx_in_frame <= 1'b1;
      end else if (rxq_data[RXB_EOF_BIT]) begin
        rx_in_frame <= 1'b0;
      end
    end
  end

endmodule

bind als_host als_host_checker u_als_host_checker (.*);
