// Ethernet CRC-32 over the byte lanes selected by the mask, lane 0 first,
// in the reflected form (the wire sends the inverted register LSB first).
module als_mac_crc #(
    parameter LANES = 8
) (
    crc_in,
    data,
    mask,
    crc_out
);

  `include "als_params.vh"
  `include "als_port.vh"

  input wire [31:0] crc_in;
  input wire [LANES*8-1:0] data;
  input wire [LANES-1:0] mask;
  output reg [31:0] crc_out;

  integer lane;
  integer bit_index;

  always @(*) begin
    crc_out = crc_in;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (mask[lane]) begin
        crc_out = crc_out ^ {24'd0, data[lane*8+:8]};
        for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
          crc_out = (crc_out >> 1) ^ (crc_out[0] ? CRC_POLY : 32'd0);
        end
      end
    end
  end

endmodule
