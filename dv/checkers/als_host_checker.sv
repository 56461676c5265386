// AXI4-Stream and port FIFO rules of als_host
`include "als_checker_arm.svh"

module als_host_checker #(
    parameter int TUSER_W = 16
) (
    input logic               clk,
    input logic               rst_n,
    input logic               sys_ready,
    input logic               s_axis_tvalid,
    input logic               s_axis_tready,
    input logic [       63:0] m_axis_tdata,
    input logic [        7:0] m_axis_tkeep,
    input logic               m_axis_tvalid,
    input logic               m_axis_tlast,
    input logic [TUSER_W-1:0] m_axis_tuser,
    input logic               m_axis_tready,
    input logic               rx_queue_valid,
    input logic               rx_queue_ready,
    input logic [       71:0] rx_queue_data,
    input logic               tx_queue_ready,
    input logic               pcf_frame_valid,
    input logic               pcf_frame_ready,
    input logic               rx_sync_frame,
    input logic               s_axis_tlast,
    input logic               host_pcf_push_valid,
    input logic               host_pcf_room,
    input logic [        7:0] time_count,
    input logic               time_pop,
    input logic               time_head_valid,
    input logic               host_enable,
    input logic [        1:0] rx_count,
    input logic               rx_cut,
    input logic               rx_data_push,
    input logic               rx_in_frame
);

  `ALS_ARM(clk, rst_n)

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
      assert (!s_axis_tready && !tx_queue_ready && !rx_queue_valid && !m_axis_tvalid)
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
      rx_queue_valid && !rx_queue_ready |=> rx_queue_valid && $stable(
      rx_queue_data
  ))
  else $error("receive beat dropped or changed before rx_queue_ready");

  // Every frame on the receive side starts with one header beat
  logic rx_queue_in_frame;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_queue_in_frame <= 1'b0;
    end else if (rx_queue_valid && rx_queue_ready) begin
      assert (rx_queue_data[RXB_HDR_BIT] == !rx_queue_in_frame)
      else $error("header beat out of place");
      if (rx_queue_data[RXB_HDR_BIT]) begin
        rx_queue_in_frame <= 1'b1;
      end else if (rx_queue_data[RXB_EOF_BIT]) begin
        rx_queue_in_frame <= 1'b0;
      end
    end
  end

  // The host is held while a frame of the synchronization unit is taken
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      rx_sync_frame |-> !s_axis_tready)
  else $error("s_axis_tready inside a frame of the synchronization unit");

  // Host gap rule, from the s_axis handshakes: a host frame is open from a
  // beat taken without tlast to the beat taken with it
  logic host_open;
  logic host_cut;
  logic [7:0] host_gap;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_open <= 1'b0;
      host_cut  <= 1'b0;
      host_gap  <= 8'd0;
    end else begin
      if (s_axis_tvalid && s_axis_tready) begin
        host_open <= !s_axis_tlast;
        if (s_axis_tlast) begin
          host_cut <= 1'b0;
        end
      end
      if (rx_cut) begin
        host_cut <= 1'b1;
      end
      if (host_open && !s_axis_tvalid && pcf_frame_valid) begin
        host_gap <= (host_gap == 8'd255) ? host_gap : host_gap + 8'd1;
      end else begin
        host_gap <= 8'd0;
      end
    end
  end

  // Wait rule: a unit frame waits at most 224 cycles behind a host frame
  // whose header has gone in
  logic [8:0] unit_wait;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unit_wait <= 9'd0;
    end else if (rx_in_frame && pcf_frame_valid) begin
      unit_wait <= (unit_wait == 9'd511) ? unit_wait : unit_wait + 9'd1;
    end else begin
      unit_wait <= 9'd0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      rx_cut |-> rx_in_frame && !host_cut && (host_gap >= 8'd64 || unit_wait >= 9'd224))
  else $error("host frame cut before a stall of 65 cycles or a wait of 224 cycles of a unit frame");

  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      host_enable && rx_in_frame && unit_wait >= 9'd224 && pcf_frame_valid && rx_count != 2'd2 |-> rx_cut)
  else $error("host frame not cut after a unit frame waited 224 cycles");

  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      rx_in_frame && unit_wait >= 9'd224 |-> !s_axis_tready)
  else $error("host beat taken after a unit frame waited 224 cycles");

  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      host_enable && host_open && !host_cut && host_gap >= 8'd64 && !s_axis_tvalid && pcf_frame_valid &&
      rx_count != 2'd2 |-> rx_cut)
  else $error("host frame not cut after a stall of 65 cycles with a waiting unit frame");

  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) host_cut |-> !rx_data_push)
  else $error("tail of a cut host frame passed on");

  // Receive times: never pushed into a full FIFO, always there for a PCF
  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      host_pcf_push_valid |-> time_count != 8'd128)
  else $error("PCF receive time pushed into a full FIFO");

  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n) time_pop |-> time_head_valid)
  else $error("PCF copy sent without its receive time");

  assert property (@(posedge clk) disable iff (!rst_n || !armed_rst_n)
      host_pcf_room |-> time_count <= 8'd124)
  else $error("host_pcf_room high with fewer than four free entries");

endmodule

bind als_host als_host_checker #(.TUSER_W(HOST_TUSER_OUT_W)) u_als_host_checker (.*);
