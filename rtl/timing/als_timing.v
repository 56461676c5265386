// Timing and egress: the time base, the schedule engine and the egress
// scheduler, with the lookahead and cluster position passed between them.
module als_timing (
    clk,
    rst_n,
    cfg_tb_rate,
    cfg_icycle_len,
    cfg_cluster_k,
    cfg_tb_corr_valid,
    cfg_tb_corr_offset,
    tb_local,
    tb_cluster,
    tb_offset,
    tb_cycle_start,
    tb_grid_offset,
    tb_grid_length,
    tb_cluster_ns,
    tb_cycle_num,
    tb_cycle_pulse,
    tb_sample_toggle,
    tb_sample_local,
    tb_sample_offset,
    tb_sample_offset_next,
    tb_sample_offset_eff,
    tb_sample_rate,
    cfg_sc_switch_req,
    cfg_sc_tt_en,
    schedule_bank_active,
    schedule_switch_pending,
    schedule_bank_switch_cycle,
    table_req_valid,
    table_req_target,
    table_req_op,
    table_req_addr,
    table_req_wdata,
    table_done,
    table_status,
    table_rdata,
    schedule_event_valid,
    schedule_event_ready,
    schedule_event_data,
    event_done_valid,
    event_done_port,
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
    sync_corr_valid,
    sync_corr_offset,
    sync_load_valid,
    sync_load_offset,
    sync_load_cycle,
    sync_load_start,
    sync_rate_adj,
    tb_corr_refused_valid,
    tb_corr_refused_source,
    counter_event_valid,
    counter_event_data,
    init_done
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_timing_tables.vh"
  `include "als_port.vh"

  input wire clk;
  input wire rst_n;
  input wire [RATE_W-1:0] cfg_tb_rate;
  input wire [31:0] cfg_icycle_len;
  input wire [2:0] cfg_cluster_k;
  input wire cfg_tb_corr_valid;
  input wire [TIME_W-1:0] cfg_tb_corr_offset;
  output wire [TIME_W-1:0] tb_local;
  output wire [TIME_W-1:0] tb_cluster;
  output wire [TIME_W-1:0] tb_offset;
  output wire [TIME_W-1:0] tb_cycle_start;
  output wire [TIME_W-1:0] tb_grid_offset;
  output wire [31:0] tb_grid_length;
  output wire [FULL_NS_W-1:0] tb_cluster_ns;
  output wire [ICYCLE_W-1:0] tb_cycle_num;
  output wire tb_cycle_pulse;
  output wire tb_sample_toggle;
  output wire [TIME_W-1:0] tb_sample_local;
  output wire [TIME_W-1:0] tb_sample_offset;
  output wire [TIME_W-1:0] tb_sample_offset_next;
  output wire [TIME_W-1:0] tb_sample_offset_eff;
  output wire [RATE_W-1:0] tb_sample_rate;
  input wire cfg_sc_switch_req;
  input wire cfg_sc_tt_en;
  output wire schedule_bank_active;
  output wire schedule_switch_pending;
  output wire [ICYCLE_W-1:0] schedule_bank_switch_cycle;
  input wire table_req_valid;
  input wire [2:0] table_req_target;
  input wire [2:0] table_req_op;
  input wire [15:0] table_req_addr;
  input wire [TBL_DATA_W-1:0] table_req_wdata;
  output wire table_done;
  output wire [1:0] table_status;
  output wire [TBL_DATA_W-1:0] table_rdata;
  output wire schedule_event_valid;
  input wire schedule_event_ready;
  output wire [SEV_W-1:0] schedule_event_data;
  input wire event_done_valid;
  input wire [PORT_W-1:0] event_done_port;
  input wire launch_request_valid;
  output wire launch_request_ready;
  input wire [TTQ_W-1:0] launch_request_data;
  input wire [QUEUES-1:0] queue_nonempty;
  input wire [QUEUES*QE_W-1:0] queue_head;
  output wire queue_pop_valid;
  output wire [QUEUE_W-1:0] queue_pop_index;
  output wire [10:0] rd_req;
  output wire [11*CELL_W-1:0] rd_cell;
  output wire [10:0] rd_half;
  output wire [10:0] rd_first;
  output wire [10:0] rd_race;
  input wire [10:0] rd_gnt;
  input wire rd_valid;
  input wire [PORT_W-1:0] rd_port;
  input wire rd_resp_half;
  input wire [BUF_WORD_W-1:0] rd_data;
  input wire [CELL_W-1:0] rd_next;
  output wire egress_release_valid;
  input wire egress_release_ready;
  output wire [REL_W-1:0] egress_release_data;
  output wire [10:0] tx_queue_valid;
  input wire [10:0] tx_queue_ready;
  output wire [11*TXB_W-1:0] tx_queue_data;
  input wire [10:0] tx_queue_flush;
  input wire [10:0] tx_queue_lost_valid;
  input wire [11*TX_LOST_W-1:0] tx_queue_lost_count;
  input wire [10:0] cfg_port_shuffle;
  input wire pcf_win_valid;
  input wire [TIME_W-1:0] pcf_win_start;
  input wire [TIME_W-1:0] pcf_win_end;
  input wire [9:0] pcf_win_ports;
  input wire sync_corr_valid;
  input wire [TIME_W-1:0] sync_corr_offset;
  input wire sync_load_valid;
  input wire [TIME_W-1:0] sync_load_offset;
  input wire [ICYCLE_W-1:0] sync_load_cycle;
  input wire [TIME_W-1:0] sync_load_start;
  input wire [RATE_W-1:0] sync_rate_adj;
  output wire tb_corr_refused_valid;
  output wire tb_corr_refused_source;
  output wire [10:0] counter_event_valid;
  output wire [11*CEV_W-1:0] counter_event_data;
  output wire init_done;

  wire [ICYCLE_W-1:0] position_number;
  wire [31:0] position_offset;
  wire [LAUNCH_W-1:0] position_start;
  wire [LAUNCH_W-1:0] position_now;
  wire tb_cycle_jump;
  wire [ALL_PORTS-1:0] protected_valid;
  wire [ALL_PORTS*LAUNCH_W-1:0] protected_time;

  // Rate, cycle length and the TT enable are registered on entry, because
  // they go straight into wide sums in the time base and the schedule
  // engine, or into the read address of its tables. A change takes effect
  // one core cycle later than at the port. The rate and the adjustment of
  // the synchronization unit are added in halves over two stages, so a
  // change of the rate takes effect two cycles later, and one of the
  // adjustment three. While the adjustment is zero the rate bypasses the
  // sum, so that without a rate correction a new rate applies one cycle
  // after the port.
  reg [SCH_LEAD_W-1:0] sch_lead_ns;
  reg [RATE_W-1:0] rate_adjust_q;
  reg [RATE_W/2-1:0] rate_low_q;
  reg rate_low_carry;
  reg [RATE_W/2-1:0] rate_high_config_q;
  reg [RATE_W/2-1:0] rate_high_adjust_q;
  reg [RATE_W-1:0] rate_effective_q;
  reg rate_adjust_zero;
  wire [RATE_W/2:0] rate_low_sum = {1'b0, cfg_tb_rate[RATE_W/2-1:0]} +
      {1'b0, rate_adjust_q[RATE_W/2-1:0]};
  reg [31:0] cfg_icycle_len_q;
  reg cfg_sc_tt_en_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_lead_ns        <= {SCH_LEAD_W{1'b0}};
      rate_adjust_q      <= {RATE_W{1'b0}};
      rate_low_q         <= {(RATE_W / 2) {1'b0}};
      rate_low_carry     <= 1'b0;
      rate_high_config_q <= {(RATE_W / 2) {1'b0}};
      rate_high_adjust_q <= {(RATE_W / 2) {1'b0}};
      rate_effective_q   <= {RATE_W{1'b0}};
      rate_adjust_zero   <= 1'b1;
      cfg_icycle_len_q   <= 32'd0;
      cfg_sc_tt_en_q     <= 1'b0;
    end else begin
      sch_lead_ns <= cfg_tb_rate[RATE_W-1-:SCH_LEAD_W];
      rate_adjust_q <= sync_rate_adj;
      rate_low_q <= rate_low_sum[RATE_W/2-1:0];
      rate_low_carry <= rate_low_sum[RATE_W/2];
      rate_high_config_q <= cfg_tb_rate[RATE_W-1:RATE_W/2];
      rate_high_adjust_q <= rate_adjust_q[RATE_W-1:RATE_W/2];
      rate_adjust_zero <= rate_adjust_q == {RATE_W{1'b0}};
      rate_effective_q <= rate_adjust_zero ? cfg_tb_rate : {
        rate_high_config_q + rate_high_adjust_q + {{(RATE_W / 2 - 1) {1'b0}}, rate_low_carry},
        rate_low_q
      };
      cfg_icycle_len_q <= cfg_icycle_len;
      cfg_sc_tt_en_q <= cfg_sc_tt_en;
    end
  end

  // The schedule lead, whole ns of SCHED_LEAD_CYCLES core cycles, follows
  // cfg_tb_rate alone and not the adjustment

  als_tbase u_tbase (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg_tb_rate           (rate_effective_q),
      .cfg_icycle_len        (cfg_icycle_len_q),
      .cfg_sc_tt_en          (cfg_sc_tt_en_q),
      .cfg_tb_corr_valid     (cfg_tb_corr_valid),
      .cfg_tb_corr_offset    (cfg_tb_corr_offset),
      .sync_corr_valid       (sync_corr_valid),
      .sync_corr_offset      (sync_corr_offset),
      .sync_load_valid       (sync_load_valid),
      .sync_load_offset      (sync_load_offset),
      .sync_load_cycle       (sync_load_cycle),
      .sync_load_start       (sync_load_start),
      .tb_corr_refused_valid (tb_corr_refused_valid),
      .tb_corr_refused_source(tb_corr_refused_source),
      .tb_local              (tb_local),
      .tb_cluster            (tb_cluster),
      .tb_offset             (tb_offset),
      .tb_cycle_start        (tb_cycle_start),
      .tb_grid_offset        (tb_grid_offset),
      .tb_grid_length        (tb_grid_length),
      .tb_cluster_ns         (tb_cluster_ns),
      .tb_cycle_num          (tb_cycle_num),
      .tb_cycle_pulse        (tb_cycle_pulse),
      .tb_cycle_jump         (tb_cycle_jump),
      .tb_sample_toggle      (tb_sample_toggle),
      .tb_sample_local       (tb_sample_local),
      .tb_sample_offset      (tb_sample_offset),
      .tb_sample_offset_next (tb_sample_offset_next),
      .tb_sample_offset_eff  (tb_sample_offset_eff),
      .tb_sample_rate        (tb_sample_rate),
      .position_number       (position_number),
      .position_offset       (position_offset),
      .position_start        (position_start),
      .position_now          (position_now)
  );

  als_sched u_sched (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .lead_ns                   (sch_lead_ns),
      .cfg_icycle_len            (cfg_icycle_len_q),
      .cfg_cluster_k             (cfg_cluster_k),
      .cfg_sc_switch_req         (cfg_sc_switch_req),
      .cfg_sc_tt_en              (cfg_sc_tt_en_q),
      .position_number           (position_number),
      .position_offset           (position_offset),
      .position_start            (position_start),
      .position_now              (position_now),
      .tb_cycle_num              (tb_cycle_num),
      .tb_cycle_jump             (tb_cycle_jump),
      .schedule_bank_active      (schedule_bank_active),
      .schedule_switch_pending   (schedule_switch_pending),
      .schedule_bank_switch_cycle(schedule_bank_switch_cycle),
      .table_req_valid           (table_req_valid),
      .table_req_target          (table_req_target),
      .table_req_op              (table_req_op),
      .table_req_addr            (table_req_addr),
      .table_req_wdata           (table_req_wdata),
      .table_done                (table_done),
      .table_status              (table_status),
      .table_rdata               (table_rdata),
      .schedule_event_valid      (schedule_event_valid),
      .schedule_event_ready      (schedule_event_ready),
      .schedule_event_data       (schedule_event_data),
      .event_done_valid          (event_done_valid),
      .event_done_port           (event_done_port),
      .protected_valid           (protected_valid),
      .protected_time            (protected_time),
      .init_done                 (init_done)
  );

  als_egress u_egress (
      .clk                 (clk),
      .rst_n               (rst_n),
      .now                 (position_now),
      .protected_valid     (protected_valid),
      .protected_time      (protected_time),
      .launch_request_valid(launch_request_valid),
      .launch_request_ready(launch_request_ready),
      .launch_request_data (launch_request_data),
      .queue_nonempty      (queue_nonempty),
      .queue_head          (queue_head),
      .queue_pop_valid     (queue_pop_valid),
      .queue_pop_index     (queue_pop_index),
      .rd_req              (rd_req),
      .rd_cell             (rd_cell),
      .rd_half             (rd_half),
      .rd_first            (rd_first),
      .rd_race             (rd_race),
      .rd_gnt              (rd_gnt),
      .rd_valid            (rd_valid),
      .rd_port             (rd_port),
      .rd_resp_half        (rd_resp_half),
      .rd_data             (rd_data),
      .rd_next             (rd_next),
      .egress_release_valid(egress_release_valid),
      .egress_release_ready(egress_release_ready),
      .egress_release_data (egress_release_data),
      .tx_queue_valid      (tx_queue_valid),
      .tx_queue_ready      (tx_queue_ready),
      .tx_queue_data       (tx_queue_data),
      .tx_queue_flush      (tx_queue_flush),
      .tx_queue_lost_valid (tx_queue_lost_valid),
      .tx_queue_lost_count (tx_queue_lost_count),
      .cfg_port_shuffle    (cfg_port_shuffle),
      .pcf_win_valid       (pcf_win_valid),
      .pcf_win_start       (pcf_win_start),
      .pcf_win_end         (pcf_win_end),
      .pcf_win_ports       ({1'b0, pcf_win_ports}),
      .counter_event_valid (counter_event_valid),
      .counter_event_data  (counter_event_data)
  );

endmodule
