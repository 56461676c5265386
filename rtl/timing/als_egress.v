// Egress scheduler for the ten network ports and the host. Each port runs
// its own guard and frame engine; this level hands out the one queue pop
// per cycle and the reference release stream in round-robin order and
// routes launch requests and buffer responses to their ports.
module als_egress (
    clk,
    rst_n,
    now,
    prot_valid,
    prot_time,
    ttq_valid,
    ttq_ready,
    ttq_data,
    q_nonempty,
    q_head,
    q_pop_valid,
    q_pop_queue,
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
    eg_rel_valid,
    eg_rel_ready,
    eg_rel_data,
    txq_valid,
    txq_ready,
    txq_data,
    txq_flush,
    cfg_port_shuffle,
    pcf_win_valid,
    pcf_win_start,
    pcf_win_end,
    cev_valid,
    cev_data
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_timing_tables.vh"

  input wire clk;
  input wire rst_n;
  input wire [LAUNCH_W-1:0] now;
  input wire [ALL_PORTS-1:0] prot_valid;
  input wire [ALL_PORTS*LAUNCH_W-1:0] prot_time;
  input wire ttq_valid;
  output wire ttq_ready;
  input wire [TTQ_W-1:0] ttq_data;
  input wire [QUEUES-1:0] q_nonempty;
  input wire [QUEUES*QE_W-1:0] q_head;
  output reg q_pop_valid;
  output reg [QUEUE_W-1:0] q_pop_queue;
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
  output reg eg_rel_valid;
  input wire eg_rel_ready;
  output reg [REL_W-1:0] eg_rel_data;
  output wire [ALL_PORTS-1:0] txq_valid;
  input wire [ALL_PORTS-1:0] txq_ready;
  output wire [ALL_PORTS*TXB_W-1:0] txq_data;
  input wire [ALL_PORTS-1:0] txq_flush;
  input wire [ALL_PORTS-1:0] cfg_port_shuffle;
  input wire pcf_win_valid;
  input wire [TIME_W-1:0] pcf_win_start;
  input wire [TIME_W-1:0] pcf_win_end;
  output wire [ALL_PORTS-1:0] cev_valid;
  output wire [ALL_PORTS*CEV_W-1:0] cev_data;

  localparam NP = ALL_PORTS;
  localparam [PORT_W:0] NP5 = NP;

  integer i;

  // Launch requests
  wire [PORT_W-1:0] tt_port = ttq_data[TTQ_PORT_LSB+:PORT_W];
  wire [NP-1:0] tt_full;
  wire tt_port_ok = tt_port < NP;
  assign ttq_ready = !tt_port_ok || !tt_full[tt_port];

  // Pop arbiter, round robin
  wire [        NP-1:0] pop_req;
  wire [NP*QTYPE_W-1:0] pop_qtype;
  reg  [        NP-1:0] pop_gnt;
  reg  [    PORT_W-1:0] pop_last;
  reg  [    PORT_W-1:0] c_pop_sel;
  reg                   c_pop_any;
  reg  [      PORT_W:0] c_pop_idx;

  always @* begin
    c_pop_any = 1'b0;
    c_pop_sel = {PORT_W{1'b0}};
    for (i = NP; i >= 1; i = i - 1) begin
      c_pop_idx = {1'b0, pop_last} + i[PORT_W:0];
      if (c_pop_idx >= NP5) begin
        c_pop_idx = c_pop_idx - NP5;
      end
      if (pop_req[c_pop_idx[PORT_W-1:0]]) begin
        c_pop_any = 1'b1;
        c_pop_sel = c_pop_idx[PORT_W-1:0];
      end
    end
    pop_gnt = {NP{1'b0}};
    pop_gnt[c_pop_sel] = c_pop_any;
    q_pop_valid = c_pop_any;
    q_pop_queue = {c_pop_sel, pop_qtype[c_pop_sel*QTYPE_W+:QTYPE_W]};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_last <= NP - 1;
    end else if (c_pop_any) begin
      pop_last <= c_pop_sel;
    end
  end

  // Reference releases, round robin into one output register
  wire [      NP-1:0] rel_valid;
  wire [NP*REL_W-1:0] rel_data;
  reg  [      NP-1:0] rel_ack;
  reg  [  PORT_W-1:0] rel_last;
  reg  [  PORT_W-1:0] c_rel_sel;
  reg                 c_rel_any;
  reg  [    PORT_W:0] c_rel_idx;
  wire                rel_load = !eg_rel_valid || eg_rel_ready;

  always @* begin
    c_rel_any = 1'b0;
    c_rel_sel = {PORT_W{1'b0}};
    for (i = NP; i >= 1; i = i - 1) begin
      c_rel_idx = {1'b0, rel_last} + i[PORT_W:0];
      if (c_rel_idx >= NP5) begin
        c_rel_idx = c_rel_idx - NP5;
      end
      if (rel_valid[c_rel_idx[PORT_W-1:0]]) begin
        c_rel_any = 1'b1;
        c_rel_sel = c_rel_idx[PORT_W-1:0];
      end
    end
    rel_ack = {NP{1'b0}};
    rel_ack[c_rel_sel] = c_rel_any && rel_load;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_last     <= NP - 1;
      eg_rel_valid <= 1'b0;
      eg_rel_data  <= {REL_W{1'b0}};
    end else if (rel_load) begin
      eg_rel_valid <= c_rel_any;
      if (c_rel_any) begin
        eg_rel_data <= rel_data[c_rel_sel*REL_W+:REL_W];
        rel_last    <= c_rel_sel;
      end
    end
  end

  // Ports
  genvar p;
  generate
    for (p = 0; p < NP; p = p + 1) begin : g_port
      als_egress_port #(
          .PORT(p)
      ) u_port (
          .clk        (clk),
          .rst_n      (rst_n),
          .now        (now),
          .prot_v     (prot_valid[p]),
          .prot_t     (prot_time[p*LAUNCH_W+:LAUNCH_W]),
          .cfg_shuffle(cfg_port_shuffle[p]),
          .win_valid  (pcf_win_valid),
          .win_start  (pcf_win_start[FRAC_W+:LAUNCH_W]),
          .win_end    (pcf_win_end[FRAC_W+:LAUNCH_W]),
          .q_nonempty (q_nonempty[p*QTYPES+:QTYPES]),
          .q_head     (q_head[p*QTYPES*QE_W+:QTYPES*QE_W]),
          .pop_req    (pop_req[p]),
          .pop_qtype  (pop_qtype[p*QTYPE_W+:QTYPE_W]),
          .pop_gnt    (pop_gnt[p]),
          .tt_push    (ttq_valid && tt_port == p && !tt_full[p]),
          .tt_entry   (ttq_data[TTQ_ENTRY_LSB+:QE_W]),
          .tt_launch  (ttq_data[TTQ_LAUNCH_LSB+:LAUNCH_W]),
          .tt_full    (tt_full[p]),
          .txq_valid  (txq_valid[p]),
          .txq_ready  (txq_ready[p]),
          .txq_data   (txq_data[p*TXB_W+:TXB_W]),
          .txq_flush  (txq_flush[p]),
          .rd_req     (rd_req[p]),
          .rd_cell    (rd_cell[p*CELL_W+:CELL_W]),
          .rd_half    (rd_half[p]),
          .rd_first   (rd_first[p]),
          .rd_race    (rd_race[p]),
          .rd_gnt     (rd_gnt[p]),
          .resp_valid (rd_valid && rd_port == p),
          .resp_data  (rd_data),
          .resp_half  (rd_resp_half),
          .resp_next  (rd_next),
          .rel_valid  (rel_valid[p]),
          .rel_data   (rel_data[p*REL_W+:REL_W]),
          .rel_ack    (rel_ack[p]),
          .cev_valid  (cev_valid[p]),
          .cev_data   (cev_data[p*CEV_W+:CEV_W])
      );
    end
  endgenerate

endmodule
