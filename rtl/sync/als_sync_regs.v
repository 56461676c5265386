// Registers 0x800 to 0x8FF of the synchronization unit. Writes are decoded
// in the cycle of the request and answer their error at once; a read keeps
// its address and answers from it in the next cycle.
module als_sync_regs (
    clk,
    rst_n,
    reg_wr_valid,
    reg_wr_addr,
    reg_wr_data,
    reg_wr_strb,
    reg_wr_error,
    reg_rd_valid,
    reg_rd_addr,
    reg_rd_data,
    reg_rd_error,
    status_state,
    status_good,
    status_members,
    status_seen_in,
    status_seen_out,
    status_last_correction,
    status_rate_adjust,
    cfg_en,
    cfg_cm,
    cfg_cs_en,
    cfg_corr_en,
    cfg_rate_en,
    cfg_restart_pulse,
    cfg_own_id,
    cfg_domain,
    cfg_priority,
    cfg_cm_id,
    cfg_ports,
    cfg_members,
    cfg_max_delay,
    cfg_accept,
    cfg_comp_delay,
    cfg_int_min,
    cfg_sync_min,
    cfg_listen_cycles,
    cfg_tentative_cycles,
    cfg_stable_cycles,
    cfg_rate_shift,
    cfg_dmac,
    cfg_cm_ports,
    cfg_sender_ports
);

  `include "als_params.vh"
  `include "als_sync.vh"

  input wire clk;
  input wire rst_n;
  input wire reg_wr_valid;
  input wire [7:0] reg_wr_addr;
  input wire [31:0] reg_wr_data;
  input wire [3:0] reg_wr_strb;
  output wire reg_wr_error;
  input wire reg_rd_valid;
  input wire [7:0] reg_rd_addr;
  output wire [31:0] reg_rd_data;
  output wire reg_rd_error;
  input wire [SYNC_STATE_W-1:0] status_state;
  input wire [7:0] status_good;
  input wire [15:0] status_members;
  input wire [15:0] status_seen_in;
  input wire [15:0] status_seen_out;
  input wire [31:0] status_last_correction;
  input wire [31:0] status_rate_adjust;
  output wire cfg_en;
  output wire cfg_cm;
  output wire cfg_cs_en;
  output wire cfg_corr_en;
  output wire cfg_rate_en;
  output reg cfg_restart_pulse;
  output wire [7:0] cfg_own_id;
  output wire [7:0] cfg_domain;
  output wire [7:0] cfg_priority;
  output wire [7:0] cfg_cm_id;
  output wire [NET_PORTS-1:0] cfg_ports;
  output wire [SYNC_MASTERS-1:0] cfg_members;
  output wire [SYNC_DELAY_W-1:0] cfg_max_delay;
  output wire [SYNC_ACCEPT_W-1:0] cfg_accept;
  output wire [SYNC_COMP_DELAY_W-1:0] cfg_comp_delay;
  output wire [SYNC_THRESH_W-1:0] cfg_int_min;
  output wire [SYNC_THRESH_W-1:0] cfg_sync_min;
  output wire [SYNC_TIMER_W-1:0] cfg_listen_cycles;
  output wire [SYNC_TIMER_W-1:0] cfg_tentative_cycles;
  output wire [SYNC_TIMER_W-1:0] cfg_stable_cycles;
  output wire [SYNC_RATE_SHIFT_W-1:0] cfg_rate_shift;
  output wire [MAC_W-1:0] cfg_dmac;
  output wire [NET_PORTS-1:0] cfg_cm_ports;
  output wire [SYNC_MASTERS*NET_PORTS-1:0] cfg_sender_ports;

  localparam CTRL_BITS = SYNC_CTRL_RATE_EN_BIT + 1;
  localparam [7:0] SENDER_PORTS_END = SYNC_REG_SENDER_PORTS + 8'h40;

  reg [CTRL_BITS-1:0] control_q;
  reg [31:0] id_q;
  reg [NET_PORTS-1:0] ports_q;
  reg [SYNC_MASTERS-1:0] members_q;
  reg [SYNC_DELAY_W-1:0] max_delay_q;
  reg [SYNC_ACCEPT_W-1:0] accept_q;
  reg [SYNC_COMP_DELAY_W-1:0] compression_delay_q;
  reg [SYNC_THRESH_W-1:0] int_min_q;
  reg [SYNC_THRESH_W-1:0] sync_min_q;
  reg [3*SYNC_TIMER_W-1:0] timers_q;
  reg [SYNC_RATE_SHIFT_W-1:0] rate_shift_q;
  reg [MAC_W-1:0] dmac_q;
  reg [NET_PORTS-1:0] cm_ports_q;
  reg [SYNC_MASTERS*NET_PORTS-1:0] sender_ports_q;

  // Byte-lane write mask
  wire [31:0] lane_mask = {
    {8{reg_wr_strb[3]}}, {8{reg_wr_strb[2]}}, {8{reg_wr_strb[1]}}, {8{reg_wr_strb[0]}}
  };

  // Address decode
  function listed;
    input [7:0] address;
    begin
      listed = (address[1:0] == 2'b00) &&
          ((address <= SYNC_REG_CM_PORTS) ||
           (address >= SYNC_REG_SENDER_PORTS && address < SENDER_PORTS_END) ||
           (address >= SYNC_REG_STATUS && address <= SYNC_REG_RATE_ADJ));
    end
  endfunction

  wire write_take = reg_wr_valid && listed(reg_wr_addr);
  wire write_sender = reg_wr_addr >= SYNC_REG_SENDER_PORTS && reg_wr_addr < SENDER_PORTS_END;
  wire [3:0] write_master = reg_wr_addr[5:2];

  assign reg_wr_error = reg_wr_valid && !listed(reg_wr_addr);

  // Register values by word address, for reads and for merging byte lanes
  // on writes; words that hold no register read as zero
  reg [31:0] view[0:63];
  integer w;
  always @(*) begin
    for (w = 0; w < 64; w = w + 1) begin
      view[w] = 32'd0;
    end
    view[SYNC_REG_CTRL[7:2]][CTRL_BITS-1:0] = control_q;
    view[SYNC_REG_ID[7:2]] = id_q;
    view[SYNC_REG_PORTS[7:2]][NET_PORTS-1:0] = ports_q;
    view[SYNC_REG_MEMBERS[7:2]][SYNC_MASTERS-1:0] = members_q;
    view[SYNC_REG_MAX_DELAY[7:2]][SYNC_DELAY_W-1:0] = max_delay_q;
    view[SYNC_REG_ACCEPT[7:2]][SYNC_ACCEPT_W-1:0] = accept_q;
    view[SYNC_REG_COMP_DELAY[7:2]][SYNC_COMP_DELAY_W-1:0] = compression_delay_q;
    view[SYNC_REG_THRESH[7:2]][SYNC_THRESH_INT_MIN_LSB+:SYNC_THRESH_W] = int_min_q;
    view[SYNC_REG_THRESH[7:2]][SYNC_THRESH_SYNC_MIN_LSB+:SYNC_THRESH_W] = sync_min_q;
    view[SYNC_REG_TIMERS[7:2]][3*SYNC_TIMER_W-1:0] = timers_q;
    view[SYNC_REG_RATE[7:2]][SYNC_RATE_SHIFT_W-1:0] = rate_shift_q;
    view[SYNC_REG_DMAC_LO[7:2]] = dmac_q[31:0];
    view[SYNC_REG_DMAC_HI[7:2]][15:0] = dmac_q[47:32];
    view[SYNC_REG_CM_PORTS[7:2]][NET_PORTS-1:0] = cm_ports_q;
    for (w = 0; w < SYNC_MASTERS; w = w + 1) begin
      view[SYNC_REG_SENDER_PORTS[7:2]+w[5:0]][NET_PORTS-1:0] = sender_ports_q[w*NET_PORTS+:NET_PORTS];
    end
    view[SYNC_REG_STATUS[7:2]][SYNC_STATUS_STATE_LSB+:SYNC_STATE_W] = status_state;
    view[SYNC_REG_STATUS[7:2]][SYNC_STATUS_GOOD_LSB+:8] = status_good;
    view[SYNC_REG_STATUS[7:2]][SYNC_STATUS_MEMBERS_LSB+:16] = status_members;
    view[SYNC_REG_SEEN[7:2]][SYNC_SEEN_IN_LSB+:16] = status_seen_in;
    view[SYNC_REG_SEEN[7:2]][SYNC_SEEN_OUT_LSB+:16] = status_seen_out;
    view[SYNC_REG_LAST_CORR[7:2]] = status_last_correction;
    view[SYNC_REG_RATE_ADJ[7:2]] = status_rate_adjust;
  end

  wire [31:0] write_merged = (view[reg_wr_addr[7:2]] & ~lane_mask) | (reg_wr_data & lane_mask);

  // Writable registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_q <= SYNC_RST_CTRL[CTRL_BITS-1:0];
      id_q <= SYNC_RST_ID;
      ports_q <= SYNC_RST_PORTS[NET_PORTS-1:0];
      members_q <= SYNC_RST_MEMBERS[SYNC_MASTERS-1:0];
      max_delay_q <= SYNC_RST_MAX_DELAY[SYNC_DELAY_W-1:0];
      accept_q <= SYNC_RST_ACCEPT[SYNC_ACCEPT_W-1:0];
      compression_delay_q <= SYNC_RST_COMP_DELAY[SYNC_COMP_DELAY_W-1:0];
      int_min_q <= SYNC_RST_THRESH[SYNC_THRESH_INT_MIN_LSB+:SYNC_THRESH_W];
      sync_min_q <= SYNC_RST_THRESH[SYNC_THRESH_SYNC_MIN_LSB+:SYNC_THRESH_W];
      timers_q <= SYNC_RST_TIMERS[3*SYNC_TIMER_W-1:0];
      rate_shift_q <= SYNC_RST_RATE[SYNC_RATE_SHIFT_W-1:0];
      dmac_q <= {SYNC_RST_DMAC_HI[15:0], SYNC_RST_DMAC_LO};
      cm_ports_q <= SYNC_RST_CM_PORTS[NET_PORTS-1:0];
      sender_ports_q <= {SYNC_MASTERS{SYNC_RST_SENDER_PORTS[NET_PORTS-1:0]}};
      cfg_restart_pulse <= 1'b0;
    end else begin
      cfg_restart_pulse <= write_take && reg_wr_addr == SYNC_REG_CTRL && reg_wr_strb[0] &&
          reg_wr_data[SYNC_CTRL_RESTART_BIT];
      if (write_take) begin
        case (reg_wr_addr)
          SYNC_REG_CTRL: control_q <= write_merged[CTRL_BITS-1:0];
          SYNC_REG_ID: id_q <= write_merged;
          SYNC_REG_PORTS: ports_q <= write_merged[NET_PORTS-1:0];
          SYNC_REG_MEMBERS: members_q <= write_merged[SYNC_MASTERS-1:0];
          SYNC_REG_MAX_DELAY: max_delay_q <= write_merged[SYNC_DELAY_W-1:0];
          SYNC_REG_ACCEPT: accept_q <= write_merged[SYNC_ACCEPT_W-1:0];
          SYNC_REG_COMP_DELAY: compression_delay_q <= write_merged[SYNC_COMP_DELAY_W-1:0];
          SYNC_REG_THRESH: begin
            int_min_q  <= write_merged[SYNC_THRESH_INT_MIN_LSB+:SYNC_THRESH_W];
            sync_min_q <= write_merged[SYNC_THRESH_SYNC_MIN_LSB+:SYNC_THRESH_W];
          end
          SYNC_REG_TIMERS: timers_q <= write_merged[3*SYNC_TIMER_W-1:0];
          SYNC_REG_RATE: rate_shift_q <= write_merged[SYNC_RATE_SHIFT_W-1:0];
          SYNC_REG_DMAC_LO: dmac_q[31:0] <= write_merged;
          SYNC_REG_DMAC_HI: dmac_q[47:32] <= write_merged[15:0];
          SYNC_REG_CM_PORTS: cm_ports_q <= write_merged[NET_PORTS-1:0];
          default: begin
            if (write_sender) begin
              sender_ports_q[write_master*NET_PORTS+:NET_PORTS] <= write_merged[NET_PORTS-1:0];
            end
          end
        endcase
      end
    end
  end

  // Reads: the address is kept and the value is taken from it in the
  // answer cycle
  reg [7:0] read_address_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_address_q <= 8'd0;
    end else if (reg_rd_valid) begin
      read_address_q <= reg_rd_addr;
    end
  end

  assign reg_rd_error = !listed(read_address_q);
  assign reg_rd_data = reg_rd_error ? 32'd0 : view[read_address_q[7:2]];

  // Fields
  assign cfg_en = control_q[SYNC_CTRL_EN_BIT];
  assign cfg_cm = control_q[SYNC_CTRL_CM_BIT];
  assign cfg_cs_en = control_q[SYNC_CTRL_CS_EN_BIT];
  assign cfg_corr_en = control_q[SYNC_CTRL_CORR_EN_BIT];
  assign cfg_rate_en = control_q[SYNC_CTRL_RATE_EN_BIT];
  assign cfg_own_id = id_q[SYNC_ID_OWN_LSB+:8];
  assign cfg_domain = id_q[SYNC_ID_DOMAIN_LSB+:8];
  assign cfg_priority = id_q[SYNC_ID_PRIORITY_LSB+:8];
  assign cfg_cm_id = id_q[SYNC_ID_CM_LSB+:8];
  assign cfg_ports = ports_q;
  assign cfg_members = members_q;
  assign cfg_max_delay = max_delay_q;
  assign cfg_accept = accept_q;
  assign cfg_comp_delay = compression_delay_q;
  assign cfg_int_min = int_min_q;
  assign cfg_sync_min = sync_min_q;
  assign cfg_listen_cycles = timers_q[SYNC_TIMERS_LISTEN_LSB+:SYNC_TIMER_W];
  assign cfg_tentative_cycles = timers_q[SYNC_TIMERS_TENTATIVE_LSB+:SYNC_TIMER_W];
  assign cfg_stable_cycles = timers_q[SYNC_TIMERS_STABLE_LSB+:SYNC_TIMER_W];
  assign cfg_rate_shift = rate_shift_q;
  assign cfg_dmac = dmac_q;
  assign cfg_cm_ports = cm_ports_q;
  assign cfg_sender_ports = sender_ports_q;

endmodule
