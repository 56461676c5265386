// Cover points of the host bridge: a core reset inside a host frame
`include "als_checker_arm.svh"

module als_host_cover (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tlast,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tlast
);

  input logic clk;
  input logic rst_n;
  input logic s_axis_tvalid;
  input logic s_axis_tready;
  input logic s_axis_tlast;
  input logic m_axis_tvalid;
  input logic m_axis_tready;
  input logic m_axis_tlast;

  `ALS_ARM(clk, rst_n)

  // Inside a frame after a beat that was not its last
  logic in_frame_in, in_frame_out, core_before;
  always @(posedge clk) begin
    core_before <= rst_n;
    if (!rst_n) begin
      in_frame_in  <= 1'b0;
      in_frame_out <= 1'b0;
    end else begin
      if (s_axis_tvalid && s_axis_tready) in_frame_in <= !s_axis_tlast;
      if (m_axis_tvalid && m_axis_tready) in_frame_out <= !m_axis_tlast;
    end
  end

  cover_reset_core_in_host_frame_in :
  cover property (@(posedge clk) disable iff (!armed_rst_n) in_frame_in && core_before && !rst_n);
  cover_reset_core_in_host_frame_out :
  cover property (@(posedge clk) disable iff (!armed_rst_n) in_frame_out && core_before && !rst_n);

endmodule

bind als_host als_host_cover u_als_host_cover (.*);
