// Egress scheduler for the ten network ports and the host. Each port runs
// its own guard and frame engine; this level hands out the one queue pop
// per cycle and the reference release stream in round-robin order and
// routes launch requests and buffer responses to their ports.
module als_egress (
    clk,
    rst_n,
    now,
    protected_valid,
    protected_time,
    launch_request_valid,
    launch_request_ready,
    launch_request_data,
    queue_nonempty,
    queue_head,
    queue_pop_valid,
    queue_pop_index,
    rd_req,
    rd_cell,
    rd_half,
    rd_first,
    rd_race,
    rd_gnt,
    rd_valid,
    rd_port,
    rd_resp_half,
    rd_data,
    rd_next,
    egress_release_valid,
    egress_release_ready,
    egress_release_data,
    tx_queue_valid,
    tx_queue_ready,
    tx_queue_data,
    tx_queue_flush,
    tx_queue_lost_valid,
    tx_queue_lost_count,
    cfg_port_shuffle,
    pcf_win_valid,
    pcf_win_start,
    pcf_win_end,
    pcf_win_ports,
    counter_event_valid,
    counter_event_data
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_timing_tables.vh"
  `include "als_port.vh"

  input wire clk;
  input wire rst_n;
  input wire [LAUNCH_W-1:0] now;
  input wire [ALL_PORTS-1:0] protected_valid;
  input wire [ALL_PORTS*LAUNCH_W-1:0] protected_time;
  input wire launch_request_valid;
  output wire launch_request_ready;
  input wire [TTQ_W-1:0] launch_request_data;
  input wire [QUEUES-1:0] queue_nonempty;
  input wire [QUEUES*QE_W-1:0] queue_head;
  output reg queue_pop_valid;
  output reg [QUEUE_W-1:0] queue_pop_index;
  output wire [ALL_PORTS-1:0] rd_req;
  output wire [ALL_PORTS*CELL_W-1:0] rd_cell;
  output wire [ALL_PORTS-1:0] rd_half;
  output wire [ALL_PORTS-1:0] rd_first;
  output wire [ALL_PORTS-1:0] rd_race;
  input wire [ALL_PORTS-1:0] rd_gnt;
  input wire rd_valid;
  input wire [PORT_W-1:0] rd_port;
  input wire rd_resp_half;
  input wire [BUF_WORD_W-1:0] rd_data;
  input wire [CELL_W-1:0] rd_next;
  output reg egress_release_valid;
  input wire egress_release_ready;
  output reg [REL_W-1:0] egress_release_data;
  output wire [ALL_PORTS-1:0] tx_queue_valid;
  input wire [ALL_PORTS-1:0] tx_queue_ready;
  output wire [ALL_PORTS*TXB_W-1:0] tx_queue_data;
  input wire [ALL_PORTS-1:0] tx_queue_flush;
  input wire [ALL_PORTS-1:0] tx_queue_lost_valid;
  input wire [ALL_PORTS*TX_LOST_W-1:0] tx_queue_lost_count;
  input wire [ALL_PORTS-1:0] cfg_port_shuffle;
  input wire pcf_win_valid;
  input wire [TIME_W-1:0] pcf_win_start;
  input wire [TIME_W-1:0] pcf_win_end;
  input wire [ALL_PORTS-1:0] pcf_win_ports;
  output wire [ALL_PORTS-1:0] counter_event_valid;
  output wire [ALL_PORTS*CEV_W-1:0] counter_event_data;

  localparam NP = ALL_PORTS;

  integer i;

  // Launch requests
  wire [PORT_W-1:0] tt_port = launch_request_data[TTQ_PORT_LSB+:PORT_W];
  wire [NP-1:0] tt_full;
  reg tt_port_full;

  // a port number past the last port is never full
  always @* begin
    tt_port_full = 1'b0;
    for (i = 0; i < NP; i = i + 1) begin
      if (tt_port == i[PORT_W-1:0]) begin
        tt_port_full = tt_full[i];
      end
    end
  end

  assign launch_request_ready = !tt_port_full;

  // Pop arbiter, round robin. The ports after the last grant are tried
  // first, through a registered mask, and the one-hot grant is encoded, so
  // the path from the queue flags to the pop stays short.
  wire [        NP-1:0] pop_req;
  wire [NP*QTYPE_W-1:0] pop_qtype;
  reg  [        NP-1:0] pop_gnt;
  reg  [        NP-1:0] pop_after;
  reg  [        NP-1:0] pop_seen_after;
  reg  [        NP-1:0] pop_seen_all;
  reg  [        NP-1:0] pop_next_after;
  wire [        NP-1:0] pop_req_after = pop_req & pop_after;
  wire                  pop_any_after = |pop_req_after;

  always @* begin
    pop_seen_after = {NP{1'b0}};
    pop_seen_all   = {NP{1'b0}};
    for (i = 1; i < NP; i = i + 1) begin
      pop_seen_after[i] = pop_seen_after[i-1] || pop_req_after[i-1];
      pop_seen_all[i]   = pop_seen_all[i-1] || pop_req[i-1];
    end
    pop_gnt = pop_any_after ? pop_req_after & ~pop_seen_after : pop_req & ~pop_seen_all;
    queue_pop_valid = |pop_req;
    queue_pop_index = {QUEUE_W{1'b0}};
    for (i = 0; i < NP; i = i + 1) begin
      if (pop_gnt[i]) begin
        queue_pop_index = queue_pop_index | {i[PORT_W-1:0], pop_qtype[i*QTYPE_W+:QTYPE_W]};
      end
    end
    pop_next_after = {NP{1'b0}};
    for (i = 1; i < NP; i = i + 1) begin
      pop_next_after[i] = pop_next_after[i-1] || pop_gnt[i-1];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_after <= {NP{1'b1}};
    end else if (queue_pop_valid) begin
      pop_after <= pop_next_after;
    end
  end

  // Reference releases, round robin into one output register, with the
  // same mask as the pops
  wire [      NP-1:0] release_valid;
  wire [NP*REL_W-1:0] release_data;
  reg  [      NP-1:0] release_ack;
  reg  [      NP-1:0] release_after;
  reg  [      NP-1:0] release_seen_after;
  reg  [      NP-1:0] release_seen_all;
  reg  [      NP-1:0] release_next_after;
  reg  [      NP-1:0] release_grant;
  reg  [   REL_W-1:0] release_pick_data;
  wire [      NP-1:0] release_valid_after = release_valid & release_after;
  wire                release_any = |release_valid;
  wire                release_load = !egress_release_valid || egress_release_ready;

  always @* begin
    release_seen_after = {NP{1'b0}};
    release_seen_all   = {NP{1'b0}};
    for (i = 1; i < NP; i = i + 1) begin
      release_seen_after[i] = release_seen_after[i-1] || release_valid_after[i-1];
      release_seen_all[i]   = release_seen_all[i-1] || release_valid[i-1];
    end
    release_grant = |release_valid_after ? release_valid_after & ~release_seen_after :
        release_valid & ~release_seen_all;
    release_pick_data = {REL_W{1'b0}};
    release_next_after = {NP{1'b0}};
    for (i = 0; i < NP; i = i + 1) begin
      if (release_grant[i]) begin
        release_pick_data = release_pick_data | release_data[i*REL_W+:REL_W];
      end
      if (i > 0) begin
        release_next_after[i] = release_next_after[i-1] || release_grant[i-1];
      end
    end
    release_ack = release_grant & {NP{release_load}};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_after <= {NP{1'b1}};
      egress_release_valid <= 1'b0;
      egress_release_data <= {REL_W{1'b0}};
    end else if (release_load) begin
      egress_release_valid <= release_any;
      if (release_any) begin
        egress_release_data <= release_pick_data;
        release_after <= release_next_after;
      end
    end
  end

  // Cluster time and the earliest start of a guarded frame, registered once
  // for all ports
  reg [LAUNCH_W-1:0] now_q;
  reg [LAUNCH_W-1:0] now_start_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q       <= {LAUNCH_W{1'b0}};
      now_start_q <= {LAUNCH_W{1'b0}};
    end else begin
      now_q       <= now;
      now_start_q <= now + EG_START_NS;
    end
  end

  // Ports
  genvar p;
  generate
    for (p = 0; p < NP; p = p + 1) begin : g_port
      als_egress_port #(
          .PORT(p)
      ) u_port (
          .clk                (clk),
          .rst_n              (rst_n),
          .now                (now_q),
          .now_start          (now_start_q),
          .protected_valid    (protected_valid[p]),
          .protected_time     (protected_time[p*LAUNCH_W+:LAUNCH_W]),
          .cfg_shuffle        (cfg_port_shuffle[p]),
          .win_valid          (pcf_win_valid && pcf_win_ports[p]),
          .win_start          (pcf_win_start[FRAC_W+:LAUNCH_W]),
          .win_end            (pcf_win_end[FRAC_W+:LAUNCH_W]),
          .queue_nonempty     (queue_nonempty[p*QTYPES+:QTYPES]),
          .queue_head         (queue_head[p*QTYPES*QE_W+:QTYPES*QE_W]),
          .pop_req            (pop_req[p]),
          .pop_qtype          (pop_qtype[p*QTYPE_W+:QTYPE_W]),
          .pop_gnt            (pop_gnt[p]),
          .tt_push            (launch_request_valid && tt_port == p && !tt_full[p]),
          .tt_entry           (launch_request_data[TTQ_ENTRY_LSB+:QE_W]),
          .tt_launch          (launch_request_data[TTQ_LAUNCH_LSB+:LAUNCH_W]),
          .tt_full            (tt_full[p]),
          .tx_queue_valid     (tx_queue_valid[p]),
          .tx_queue_ready     (tx_queue_ready[p]),
          .tx_queue_data      (tx_queue_data[p*TXB_W+:TXB_W]),
          .tx_queue_flush     (tx_queue_flush[p]),
          .tx_queue_lost_valid(tx_queue_lost_valid[p]),
          .tx_queue_lost_count(tx_queue_lost_count[p*TX_LOST_W+:TX_LOST_W]),
          .rd_req             (rd_req[p]),
          .rd_cell            (rd_cell[p*CELL_W+:CELL_W]),
          .rd_half            (rd_half[p]),
          .rd_first           (rd_first[p]),
          .rd_race            (rd_race[p]),
          .rd_gnt             (rd_gnt[p]),
          .resp_valid         (rd_valid && rd_port == p),
          .resp_data          (rd_data),
          .resp_half          (rd_resp_half),
          .resp_next          (rd_next),
          .release_valid      (release_valid[p]),
          .release_data       (release_data[p*REL_W+:REL_W]),
          .release_ack        (release_ack[p]),
          .counter_event_valid(counter_event_valid[p]),
          .counter_event_data (counter_event_data[p*CEV_W+:CEV_W])
      );
    end
  endgenerate

endmodule
