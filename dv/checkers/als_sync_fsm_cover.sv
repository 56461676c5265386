// Cover points of the synchronization states and their transitions
`include "als_checker_arm.svh"

module als_sync_fsm_cover (
    clk,
    rst_n,
    cfg_restart_pulse,
    event_acknowledge,
    event_load_refused,
    state
);

  `include "als_params.vh"
  `include "als_sync.vh"

  input logic clk;
  input logic rst_n;
  input logic cfg_restart_pulse;
  input logic event_acknowledge;
  input logic event_load_refused;
  input logic [SYNC_STATE_W-1:0] state;

  `ALS_ARM(clk, rst_n)

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !armed_rst_n);

  // State of the last cycle; a transition is a pair of it and the state now
  logic [SYNC_STATE_W-1:0] state_before;
  always @(posedge clk) state_before <= state;

  function automatic logic moved(input logic [SYNC_STATE_W-1:0] previous,
                                 input logic [SYNC_STATE_W-1:0] current,
                                 input logic [SYNC_STATE_W-1:0] from,
                                 input logic [SYNC_STATE_W-1:0] to);
    return previous == from && current == to;
  endfunction

  // States entered
  cover_sync_state_listening : cover property (state == SYNC_LISTEN && state_before != SYNC_LISTEN);
  cover_sync_state_coldstart_sent : cover property (state == SYNC_CS_SENT && state_before != SYNC_CS_SENT);
  cover_sync_state_waiting : cover property (state == SYNC_CS_WAIT && state_before != SYNC_CS_WAIT);
  cover_sync_state_acknowledged : cover property (state == SYNC_ACKED && state_before != SYNC_ACKED);
  cover_sync_state_tentative : cover property (state == SYNC_TENTATIVE && state_before != SYNC_TENTATIVE);
  cover_sync_state_stable : cover property (state == SYNC_STABLE && state_before != SYNC_STABLE);

  // Transitions of the state table
  cover_sync_transition_disabled_to_listening :
  cover property (moved(state_before, state, SYNC_DISABLED, SYNC_LISTEN));
  cover_sync_transition_listening_to_coldstart_sent :
  cover property (moved(state_before, state, SYNC_LISTEN, SYNC_CS_SENT));
  cover_sync_transition_listening_to_acknowledged :
  cover property (moved(state_before, state, SYNC_LISTEN, SYNC_ACKED));
  cover_sync_transition_listening_to_tentative :
  cover property (moved(state_before, state, SYNC_LISTEN, SYNC_TENTATIVE));
  cover_sync_transition_listening_to_stable :
  cover property (moved(state_before, state, SYNC_LISTEN, SYNC_STABLE));
  cover_sync_transition_coldstart_sent_to_waiting :
  cover property (moved(state_before, state, SYNC_CS_SENT, SYNC_CS_WAIT));
  cover_sync_transition_coldstart_sent_to_acknowledged :
  cover property (moved(state_before, state, SYNC_CS_SENT, SYNC_ACKED));
  cover_sync_transition_coldstart_sent_to_stable :
  cover property (moved(state_before, state, SYNC_CS_SENT, SYNC_STABLE));
  cover_sync_transition_waiting_to_tentative :
  cover property (moved(state_before, state, SYNC_CS_WAIT, SYNC_TENTATIVE));
  cover_sync_transition_waiting_to_acknowledged :
  cover property (moved(state_before, state, SYNC_CS_WAIT, SYNC_ACKED));
  cover_sync_transition_waiting_to_listening :
  cover property (moved(state_before, state, SYNC_CS_WAIT, SYNC_LISTEN));
  cover_sync_transition_acknowledged_to_tentative :
  cover property (moved(state_before, state, SYNC_ACKED, SYNC_TENTATIVE));
  cover_sync_transition_acknowledged_to_listening :
  cover property (moved(state_before, state, SYNC_ACKED, SYNC_LISTEN));
  cover_sync_transition_tentative_to_acknowledged :
  cover property (moved(state_before, state, SYNC_TENTATIVE, SYNC_ACKED));
  cover_sync_transition_tentative_to_stable :
  cover property (moved(state_before, state, SYNC_TENTATIVE, SYNC_STABLE));
  cover_sync_transition_tentative_to_listening :
  cover property (moved(state_before, state, SYNC_TENTATIVE, SYNC_LISTEN));
  cover_sync_transition_stable_to_listening :
  cover property (moved(state_before, state, SYNC_STABLE, SYNC_LISTEN));
  cover_sync_transition_enabled_to_disabled :
  cover property (state == SYNC_DISABLED && state_before != SYNC_DISABLED);

  // Changes that keep or share a state
  cover_sync_tentative_moves_time_line :
  cover property (state == SYNC_TENTATIVE && event_acknowledge);
  cover_sync_restart_from_stable : cover property (state == SYNC_STABLE && cfg_restart_pulse);
  cover_sync_load_refused : cover property (event_load_refused);

endmodule

bind als_sync_fsm als_sync_fsm_cover u_als_sync_fsm_cover (.*);
