// Stage 0 of the commit stage: what a commit request alone decides, before
// its flow state is read (due period, copy masks, length check).
module als_rfilt_prep (
    cmq,
    cycle,
    cfg_port_es,
    cfg_port_hold,
    due_passed,
    due,
    hold,
    es_race,
    race_trim,
    race_all,
    too_long
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_fwd_tables.vh"

  input wire [CMQ_W-1:0] cmq;
  input wire [PERIOD_W-1:0] cycle;
  input wire [PORT_MASK_W-1:0] cfg_port_es;
  input wire [PORT_MASK_W-1:0] cfg_port_hold;
  output wire due_passed;
  output wire [PERIOD_W-1:0] due;
  output wire [PORT_MASK_W-1:0] hold;
  output wire [PORT_MASK_W-1:0] es_race;
  output reg [PORT_MASK_W-1:0] race_trim;
  output wire [PORT_MASK_W-1:0] race_all;
  output wire too_long;

  localparam HOST_BIT = {1'b1, {(PORT_MASK_W - 1) {1'b0}}};

  `include "als_popcount.vh"

  wire [PORT_MASK_W-1:0] c_mask = cmq[CMQ_LKR_LSB+LKR_MASK_LSB+:PORT_MASK_W];
  wire [PORT_MASK_W-1:0] c_race = cmq[CMQ_LKR_LSB+LKR_RACE_MASK_LSB+:PORT_MASK_W];
  wire [PORT_MASK_W-1:0] c_holdm = cmq[CMQ_LKR_LSB+LKR_HOLD_MASK_LSB+:PORT_MASK_W];
  wire c_flow_valid = cmq[CMQ_LKR_LSB+LKR_FLOW_VALID_BIT];
  wire [LEN_W-1:0] c_max_len = cmq[CMQ_LKR_LSB+LKR_MAX_LEN_LSB+:LEN_W];
  wire c_lag = cmq[CMQ_LKR_LSB+LKR_LAG_BIT];
  wire [FS_PLOG2_W-1:0] c_plog2 = cmq[CMQ_LKR_LSB+LKR_PERIOD_LOG2_LSB+:FS_PLOG2_W];
  wire [LEN_W-1:0] c_len = cmq[CMQ_LEN_LSB+:LEN_W];
  wire c_rtag = cmq[CMQ_RTAG_BIT];
  wire [TAG_PERIOD_W-1:0] c_tag_period = cmq[CMQ_TAG_PERIOD_LSB+:TAG_PERIOD_W];

  // current period of the flow
  wire [PERIOD_W-1:0] kmask = {PERIOD_W{1'b1}} << c_plog2;
  wire [PERIOD_W-1:0] pnow = cycle & kmask;
  wire [PERIOD_W-1:0] period_len = {{(PERIOD_W - 1) {1'b0}}, 1'b1} << c_plog2;

  // due period from the source period: age is how many cycles the
  // source period lies before the current one
  wire [TAG_PERIOD_W-1:0] src = c_rtag ? (c_tag_period & kmask[TAG_PERIOD_W-1:0]) :
      pnow[TAG_PERIOD_W-1:0];
  wire [TAG_PERIOD_W-1:0] age = pnow[TAG_PERIOD_W-1:0] - src;
  wire [TAG_PERIOD_W-1:0] lag_len = c_lag ? period_len[TAG_PERIOD_W-1:0] : {TAG_PERIOD_W{1'b0}};
  assign due_passed = age > lag_len;
  assign due = (c_lag & (age == {TAG_PERIOD_W{1'b0}})) ? pnow + period_len : pnow;

  // copies of a TT frame
  assign hold = c_holdm & ~HOST_BIT;
  assign es_race = hold & cfg_port_es & ~cfg_port_hold;
  assign race_all = (c_race & ~HOST_BIT & ~cfg_port_es) | (c_mask & HOST_BIT);

  // Every copy fits the reference count: at most eleven held ports and
  // eleven queued copies
  always @(*) race_trim = race_all;

  assign too_long = c_flow_valid & (c_max_len != {LEN_W{1'b0}}) & (c_len > c_max_len);

endmodule
