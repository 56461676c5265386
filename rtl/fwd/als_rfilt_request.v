// Stage 0 of the commit stage: what a commit request alone decides, before
// its flow state is read (due period, copy masks, length check).
module als_rfilt_request (
    request,
    cycle,
    cfg_port_es,
    cfg_port_hold,
    due_passed,
    due,
    hold,
    end_system_race,
    race,
    too_long
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_fwd_tables.vh"

  input wire [CMQ_W-1:0] request;
  input wire [PERIOD_W-1:0] cycle;
  input wire [PORT_MASK_W-1:0] cfg_port_es;
  input wire [PORT_MASK_W-1:0] cfg_port_hold;
  output wire due_passed;
  output wire [PERIOD_W-1:0] due;
  output wire [PORT_MASK_W-1:0] hold;
  output wire [PORT_MASK_W-1:0] end_system_race;
  output wire [PORT_MASK_W-1:0] race;
  output wire too_long;

  localparam HOST_BIT = {1'b1, {(PORT_MASK_W - 1) {1'b0}}};

  wire [PORT_MASK_W-1:0] request_mask = request[CMQ_LKR_LSB+LKR_MASK_LSB+:PORT_MASK_W];
  wire [PORT_MASK_W-1:0] request_race = request[CMQ_LKR_LSB+LKR_RACE_MASK_LSB+:PORT_MASK_W];
  wire request_tt = request[CMQ_LKR_LSB+LKR_CLASS_LSB+:CLASS_W] == CLASS_TT;
  wire request_flow_valid = request[CMQ_LKR_LSB+LKR_FLOW_VALID_BIT];
  wire [LEN_W-1:0] request_max_len = request[CMQ_LKR_LSB+LKR_MAX_LEN_LSB+:LEN_W];
  wire request_lag = request[CMQ_LKR_LSB+LKR_LAG_BIT];
  wire [FS_PLOG2_W-1:0] request_period_log2 = request[CMQ_LKR_LSB+LKR_PERIOD_LOG2_LSB+:FS_PLOG2_W];
  wire [LEN_W-1:0] request_len = request[CMQ_LEN_LSB+:LEN_W];
  wire request_tag = request[CMQ_RTAG_BIT];
  wire [TAG_PERIOD_W-1:0] request_tag_period = request[CMQ_TAG_PERIOD_LSB+:TAG_PERIOD_W];

  // current period of the flow
  wire [PERIOD_W-1:0] period_mask = {PERIOD_W{1'b1}} << request_period_log2;
  wire [PERIOD_W-1:0] period_now = cycle & period_mask;
  wire [PERIOD_W-1:0] period_len = {{(PERIOD_W - 1) {1'b0}}, 1'b1} << request_period_log2;

  // due period from the source period: age is how many cycles the
  // source period lies before the current one
  wire [TAG_PERIOD_W-1:0] source = request_tag ?
      (request_tag_period & period_mask[TAG_PERIOD_W-1:0]) : period_now[TAG_PERIOD_W-1:0];
  wire [TAG_PERIOD_W-1:0] age = period_now[TAG_PERIOD_W-1:0] - source;
  wire [TAG_PERIOD_W-1:0] lag_len = request_lag ? period_len[TAG_PERIOD_W-1:0] :
      {TAG_PERIOD_W{1'b0}};
  assign due_passed = age > lag_len;
  assign due = (request_lag & (age == {TAG_PERIOD_W{1'b0}})) ? period_now + period_len : period_now;

  // copies of a TT frame: every network port of the TT mask is held
  assign hold = request_tt & request_flow_valid ? request_mask & ~HOST_BIT : {PORT_MASK_W{1'b0}};
  assign end_system_race = hold & cfg_port_es & ~cfg_port_hold;

  // Every copy fits the reference count: at most eleven held ports and
  // eleven queued copies
  assign race = (request_race & ~HOST_BIT & ~cfg_port_es) | (request_mask & HOST_BIT);

  assign too_long = request_flow_valid & (request_max_len != {LEN_W{1'b0}}) &
      (request_len > request_max_len);

endmodule
