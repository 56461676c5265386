// Reset handshake of one half of a port FIFO. Both halves step through
// run, isolate, cleared and ready, and a half moves on only once the
// other half has reached its phase, so a pointer is cleared only while
// the other side ignores it and traffic resumes only once both are clear.
module als_afifo_control (
    clk,
    pair_rst_n,
    own_reset_request,
    peer_reset_request,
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
  input wire own_reset_request;
  input wire peer_reset_request;
  input wire [1:0] peer_phase;
  output reg [1:0] phase;
  output wire clear;
  output wire active;
  output wire flush;

  reg  cleared;
  wire peer_isolated;
  wire reset_cause;

  assign reset_cause = own_reset_request | peer_reset_request;
  assign peer_isolated = (peer_phase == FIFO_PHASE_ISOLATE) | (peer_phase == FIFO_PHASE_CLEARED);
  assign clear = (phase == FIFO_PHASE_ISOLATE) & peer_isolated & ~cleared;
  assign active = (phase == FIFO_PHASE_RUN) & ~reset_cause;
  assign flush = (phase != FIFO_PHASE_RUN) | reset_cause;

  // phase steps
  always @(posedge clk or negedge pair_rst_n) begin
    if (!pair_rst_n) begin
      phase   <= FIFO_PHASE_CLEARED;
      cleared <= 1'b1;
    end else begin
      case (phase)
        FIFO_PHASE_RUN: begin
          cleared <= 1'b0;
          if ((peer_phase == FIFO_PHASE_ISOLATE) | (reset_cause & (peer_phase == FIFO_PHASE_RUN))) begin
            phase <= FIFO_PHASE_ISOLATE;
          end
        end
        FIFO_PHASE_ISOLATE: begin
          if (clear) begin
            cleared <= 1'b1;
          end
          // the pointer cleared last cycle has settled before the phase moves
          if (cleared) begin
            phase <= FIFO_PHASE_CLEARED;
          end
        end
        FIFO_PHASE_CLEARED: begin
          if (~own_reset_request & ((peer_phase == FIFO_PHASE_CLEARED) | (peer_phase == FIFO_PHASE_READY))) begin
            phase <= FIFO_PHASE_READY;
          end
        end
        default: begin
          if ((peer_phase == FIFO_PHASE_READY) | (peer_phase == FIFO_PHASE_RUN)) begin
            phase <= FIFO_PHASE_RUN;
          end
        end
      endcase
    end
  end

endmodule
