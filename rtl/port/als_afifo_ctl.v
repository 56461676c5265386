// Reset handshake of one half of a port FIFO. Both halves step through
// run, isolate, cleared and ready, and a half moves on only once the
// other half has reached its phase, so a pointer is cleared only while
// the other side ignores it and traffic resumes only once both are clear.
module als_afifo_ctl (
    clk,
    pair_rst_n,
    own_rst_req,
    peer_rst_req,
    peer_phase,
    phase,
    clear,
    active,
    flush
);

  `include "als_params.vh"
  `include "als_port.vh"

  input wire clk;
  input wire pair_rst_n;
  input wire own_rst_req;
  input wire peer_rst_req;
  input wire [1:0] peer_phase;
  output reg [1:0] phase;
  output wire clear;
  output wire active;
  output wire flush;

  reg  cleared;
  wire peer_isolated;
  wire cause;

  assign cause = own_rst_req | peer_rst_req;
  assign peer_isolated = (peer_phase == AFP_ISOLATE) | (peer_phase == AFP_CLEARED);
  assign clear = (phase == AFP_ISOLATE) & peer_isolated & ~cleared;
  assign active = (phase == AFP_RUN) & ~cause;
  assign flush = (phase != AFP_RUN) | cause;

  // phase steps
  always @(posedge clk or negedge pair_rst_n) begin
    if (!pair_rst_n) begin
      phase   <= AFP_CLEARED;
      cleared <= 1'b1;
    end else begin
      case (phase)
        AFP_RUN: begin
          cleared <= 1'b0;
          if ((peer_phase == AFP_ISOLATE) | (cause & (peer_phase == AFP_RUN))) begin
            phase <= AFP_ISOLATE;
          end
        end
        AFP_ISOLATE: begin
          if (clear) begin
            cleared <= 1'b1;
          end
          // the pointer cleared last cycle has settled before the phase moves
          if (cleared) begin
            phase <= AFP_CLEARED;
          end
        end
        AFP_CLEARED: begin
          if (~own_rst_req & ((peer_phase == AFP_CLEARED) | (peer_phase == AFP_READY))) begin
            phase <= AFP_READY;
          end
        end
        default: begin
          if ((peer_phase == AFP_READY) | (peer_phase == AFP_RUN)) begin
            phase <= AFP_RUN;
          end
        end
      endcase
    end
  end

endmodule
