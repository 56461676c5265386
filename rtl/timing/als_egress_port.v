// Egress for one port. A four-stage guard pipeline checks the first
// waiting non-TT frame against the protected launch from its projected
// start on the wire; the frame engine then picks one frame at a time,
// reads its words through the buffer arbiter into a small word FIFO, and
// the push side turns header and words into transmit FIFO beats. Aborts
// are owed as a count and reported on the counter stream only after it
// has been quiet for a while, so that a burst of frames lost in a
// transmit reset does not overrun the register block's event FIFO.
module als_egress_port #(
    parameter PORT = 0
) (
    clk,
    rst_n,
    now,
    now_start,
    protected_valid,
    protected_time,
    cfg_shuffle,
    win_valid,
    win_start,
    win_end,
    queue_nonempty,
    queue_head,
    pop_req,
    pop_qtype,
    pop_gnt,
    tt_push,
    tt_entry,
    tt_launch,
    tt_full,
    tx_queue_valid,
    tx_queue_ready,
    tx_queue_data,
    tx_queue_flush,
    tx_queue_lost_valid,
    tx_queue_lost_count,
    rd_req,
    rd_cell,
    rd_half,
    rd_first,
    rd_race,
    rd_gnt,
    resp_valid,
    resp_data,
    resp_half,
    resp_next,
    release_valid,
    release_data,
    release_ack,
    counter_event_valid,
    counter_event_data
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_events.vh"
  `include "als_timing_tables.vh"
  `include "als_port.vh"

  input wire clk;
  input wire rst_n;
  // cluster time and the earliest guarded start, both registered by als_egress
  input wire [LAUNCH_W-1:0] now;
  input wire [LAUNCH_W-1:0] now_start;
  input wire protected_valid;
  input wire [LAUNCH_W-1:0] protected_time;
  input wire cfg_shuffle;
  input wire win_valid;
  input wire [LAUNCH_W-1:0] win_start;
  input wire [LAUNCH_W-1:0] win_end;
  input wire [QTYPES-1:0] queue_nonempty;
  input wire [QTYPES*QE_W-1:0] queue_head;
  output reg pop_req;
  output reg [QTYPE_W-1:0] pop_qtype;
  input wire pop_gnt;
  input wire tt_push;
  input wire [QE_W-1:0] tt_entry;
  input wire [LAUNCH_W-1:0] tt_launch;
  output wire tt_full;
  output wire tx_queue_valid;
  input wire tx_queue_ready;
  output wire [TXB_W-1:0] tx_queue_data;
  input wire tx_queue_flush;
  input wire tx_queue_lost_valid;
  input wire [TX_LOST_W-1:0] tx_queue_lost_count;
  output wire rd_req;
  output wire [CELL_W-1:0] rd_cell;
  output wire rd_half;
  output wire rd_first;
  output wire rd_race;
  input wire rd_gnt;
  input wire resp_valid;
  input wire [BUF_WORD_W-1:0] resp_data;
  input wire resp_half;
  input wire [CELL_W-1:0] resp_next;
  output reg release_valid;
  output reg [REL_W-1:0] release_data;
  input wire release_ack;
  output reg counter_event_valid;
  output reg [CEV_W-1:0] counter_event_data;

  localparam IS_HOST = (PORT == HOST_PORT);
  localparam IS_10G = (PORT >= FIRST_XGMII_PORT) && !IS_HOST;
  localparam DEPTH = (PORT >= FIRST_XGMII_PORT) ? 2 : 1;
  localparam [5:0] OVERHEAD = IS_10G ? EG_OVERHEAD_10G : EG_OVERHEAD_1G;
  localparam [23:0] BYTE_Q16 = IS_10G ? EG_BYTE_Q16_10G : EG_BYTE_Q16_1G;
  localparam LW = LAUNCH_W;
  localparam HOLD = EG_POP_BLACKOUT + 1;
  localparam [CEV_INDEX_W-1:0] PORT_INDEX = PORT;
  localparam [LEN_W-1:0] BEAT_BYTES = 8;
  localparam [LEN_W-1:0] FCS_LEN = FCS_BYTES;
  localparam [LEN_W-1:0] PADDED_LEN = MIN_FRAME_STORED;
  // bytes on the wire of a network port: the transmit MAC pads to 60, then the FCS
  wire [LEN_W-1:0] wire_length;
  localparam [REF_COUNT_W-1:0] ONE_REF = 1;

  integer i;

  // TT launch requests
  reg [QE_W-1:0] tt_entries[0:EG_TTQ_DEPTH-1];
  reg [LW-1:0] tt_launches[0:EG_TTQ_DEPTH-1];
  reg [EG_TTQ_PTR_W-1:0] tt_read_pointer, tt_write_pointer;
  reg  [EG_TTQ_PTR_W:0] tt_count;
  wire                  tt_not_empty = tt_count != 0;
  wire [      QE_W-1:0] tt_head_entry = tt_entries[tt_read_pointer];
  wire [        LW-1:0] tt_head_launch = tt_launches[tt_read_pointer];
  reg                   tt_pop;
  assign tt_full = tt_count == EG_TTQ_DEPTH;

  // A new head request is picked only after its launch time and length have
  // passed the four guard stages, so the projected wire-free time that the
  // pick leaves behind belongs to this request and not to an older one.
  reg  [HOLD-1:0] tt_new;
  wire            tt_head_moves = tt_pop || (tt_push && !tt_not_empty);
  wire            tt_ready_to_pick = tt_not_empty && !(|tt_new);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tt_read_pointer    <= {EG_TTQ_PTR_W{1'b0}};
      tt_write_pointer    <= {EG_TTQ_PTR_W{1'b0}};
      tt_count <= {(EG_TTQ_PTR_W + 1) {1'b0}};
      tt_new   <= {HOLD{1'b0}};
      for (i = 0; i < EG_TTQ_DEPTH; i = i + 1) begin
        tt_entries[i]  <= {QE_W{1'b0}};
        tt_launches[i] <= {LW{1'b0}};
      end
    end else begin
      if (tt_push) begin
        tt_entries[tt_write_pointer] <= tt_entry;
        tt_launches[tt_write_pointer] <= tt_launch;
        tt_write_pointer <= tt_write_pointer + 1'b1;
      end
      if (tt_pop) begin
        tt_read_pointer <= tt_read_pointer + 1'b1;
      end
      tt_count <= tt_count + {{EG_TTQ_PTR_W{1'b0}}, tt_push} - {{EG_TTQ_PTR_W{1'b0}}, tt_pop};
      tt_new   <= tt_head_moves ? {HOLD{1'b1}} : {tt_new[HOLD-2:0], 1'b0};
    end
  end

  // Candidate: first non-empty of PCF, race, RC, BE
  reg  [   HOLD-1:0] hold;
  wire               hold_any = |hold;
  reg                candidate_valid;
  reg  [QTYPE_W-1:0] candidate_queue_type;

  always @* begin
    candidate_valid = 1'b0;
    candidate_queue_type = QTYPE_BE;
    for (i = QTYPES - 1; i >= 0; i = i - 1) begin
      if (queue_nonempty[i]) begin
        candidate_valid = 1'b1;
        candidate_queue_type = i[QTYPE_W-1:0];
      end
    end
  end

  wire [QE_W-1:0] candidate_entry = queue_head[candidate_queue_type*QE_W+:QE_W];

  // The guard charges the padded length, because the transmit MAC pads
  // short frames to 60 bytes and the wire stays busy for the padding.
  wire [LEN_W-1:0] candidate_length = candidate_entry[QE_LEN_LSB+:LEN_W];
  wire [LEN_W-1:0] tt_head_length = tt_head_entry[QE_LEN_LSB+:LEN_W];
  // Below 60 means nothing above bit 5 and not 60 to 63. We write it out
  // because the plain compare left synthesis short of the margin elsewhere.
  wire candidate_short = candidate_length[LEN_W-1:6] == 0 && candidate_length[5:2] != 4'hf;
  wire tt_head_short = tt_head_length[LEN_W-1:6] == 0 && tt_head_length[5:2] != 4'hf;
  wire [LEN_W-1:0] candidate_wire_length = candidate_short ? PADDED_LEN : candidate_length;
  wire [LEN_W-1:0] tt_head_wire_length = tt_head_short ? PADDED_LEN : tt_head_length;

  // Guard pipeline
  reg [LW-1:0] projected_free;
  reg guard_valid_s1, guard_valid_s2, guard_valid_s3, guard_valid_s4;
  reg [QTYPE_W-1:0]
      guard_queue_type_s1, guard_queue_type_s2, guard_queue_type_s3, guard_queue_type_s4;
  reg [LEN_W-1:0] guard_length_s1;
  reg [LEN_W-1:0] guard_tt_length_s1;
  reg [LW-1:0] guard_tt_launch_s1;
  reg
      guard_protected_valid_s1,
      guard_tt_valid_s1,
      guard_protected_valid_s2,
      guard_protected_valid_s3;
  reg [LW-1:0] guard_protected_time_s1, guard_protected_time_s2, guard_protected_time_s3;
  reg [LW-1:0] guard_start_s2;
  reg [LW-1:0] guard_tt_start_s2;
  reg [15:0] guard_duration_s2, guard_tt_duration_s2;
  reg [LW-1:0] guard_end_s3, guard_tt_end_s3, guard_end_s4, guard_tt_end_s4;
  reg guard_pass_s4;

  wire [LW-1:0] guard_protected_tt_diff_s1 = guard_protected_time_s1 - guard_tt_launch_s1;
  wire [LW-1:0] guard_free_now_diff = projected_free - now_start;
  wire [LW-1:0] guard_free_tt_diff_s1 = projected_free - guard_tt_launch_s1;
  // wire time in ns, rounded up from the 16-bit fraction
  // A 10G frame is also charged up to the next start lane, with its padded
  // length rounded up to a multiple of four. That covers the longest gap of
  // the deficit count, which egress does not know.
  wire [1:0] guard_round_s1 = IS_10G ? 2'd0 - guard_length_s1[1:0] : 2'd0;
  wire [1:0] guard_tt_round_s1 = IS_10G ? 2'd0 - guard_tt_length_s1[1:0] : 2'd0;
  wire [5:0] guard_overhead_s1 = {OVERHEAD[5:2], guard_round_s1};
  wire [5:0] guard_tt_overhead_s1 = {OVERHEAD[5:2], guard_tt_round_s1};
  wire [31:0] guard_duration_q16_s1 = ({21'd0, guard_length_s1} + {26'd0, guard_overhead_s1}) * {8'd0, BYTE_Q16};
  wire [31:0] guard_tt_duration_q16_s1 = ({21'd0, guard_tt_length_s1} + {26'd0, guard_tt_overhead_s1}) * {8'd0, BYTE_Q16};
  wire [15:0] guard_duration_s1 = guard_duration_q16_s1[31:16] + {15'd0, |guard_duration_q16_s1[15:0]};
  wire [15:0] guard_tt_duration_s1 = guard_tt_duration_q16_s1[31:16] + {15'd0, |guard_tt_duration_q16_s1[15:0]};
  wire [LW-1:0] guard_protected_end_diff_s3 = guard_protected_time_s3 - guard_end_s3;
  wire [LW-1:0] guard_window_start_diff_s3 = win_start - guard_end_s3;
  // A frame may follow the PCF window only when the window has ended by its
  // pick. Its projected start is up to EG_START_NS later than the real one,
  // so it can't stand for the start here.
  wire [LW-1:0] guard_window_end_diff_s3 = now_start - win_end - EG_START_NS;
  wire guard_window_ok_s3 = cfg_shuffle || !win_valid || guard_queue_type_s3 == QTYPE_PCF || !guard_window_start_diff_s3[LW-1] || !guard_window_end_diff_s3[LW-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_valid_s1           <= 1'b0;
      guard_valid_s2           <= 1'b0;
      guard_valid_s3           <= 1'b0;
      guard_valid_s4           <= 1'b0;
      guard_queue_type_s1      <= QTYPE_PCF;
      guard_queue_type_s2      <= QTYPE_PCF;
      guard_queue_type_s3      <= QTYPE_PCF;
      guard_queue_type_s4      <= QTYPE_PCF;
      guard_length_s1          <= {LEN_W{1'b0}};
      guard_tt_length_s1       <= {LEN_W{1'b0}};
      guard_tt_launch_s1       <= {LW{1'b0}};
      guard_protected_valid_s1 <= 1'b0;
      guard_tt_valid_s1        <= 1'b0;
      guard_protected_valid_s2 <= 1'b0;
      guard_protected_valid_s3 <= 1'b0;
      guard_protected_time_s1  <= {LW{1'b0}};
      guard_protected_time_s2  <= {LW{1'b0}};
      guard_protected_time_s3  <= {LW{1'b0}};
      guard_start_s2           <= {LW{1'b0}};
      guard_tt_start_s2        <= {LW{1'b0}};
      guard_duration_s2        <= 16'd0;
      guard_tt_duration_s2     <= 16'd0;
      guard_end_s3             <= {LW{1'b0}};
      guard_tt_end_s3          <= {LW{1'b0}};
      guard_end_s4             <= {LW{1'b0}};
      guard_tt_end_s4          <= {LW{1'b0}};
      guard_pass_s4            <= 1'b0;
    end else begin
      // stage 1: candidate, protected launch and the waiting request
      guard_valid_s1 <= candidate_valid && !hold_any;
      guard_queue_type_s1 <= candidate_queue_type;
      guard_length_s1 <= candidate_wire_length;
      guard_tt_length_s1 <= tt_head_wire_length;
      guard_tt_launch_s1 <= tt_head_launch;
      guard_protected_valid_s1 <= protected_valid;
      guard_tt_valid_s1 <= tt_not_empty;
      guard_protected_time_s1 <= protected_time;

      // stage 2: protected launch, projected start and wire time
      guard_valid_s2 <= guard_valid_s1 && !hold_any;
      guard_queue_type_s2 <= guard_queue_type_s1;
      guard_protected_valid_s2 <= guard_protected_valid_s1 || guard_tt_valid_s1;
      guard_protected_time_s2     <= (guard_protected_valid_s1 && (!guard_tt_valid_s1 || guard_protected_tt_diff_s1[LW-1])) ? guard_protected_time_s1 : guard_tt_launch_s1;
      guard_start_s2 <= guard_free_now_diff[LW-1] ? now_start : projected_free;
      guard_tt_start_s2 <= guard_free_tt_diff_s1[LW-1] ? guard_tt_launch_s1 : projected_free;
      guard_duration_s2 <= guard_duration_s1;
      guard_tt_duration_s2 <= guard_tt_duration_s1;

      // stage 3: projected end
      guard_valid_s3 <= guard_valid_s2 && !hold_any;
      guard_queue_type_s3 <= guard_queue_type_s2;
      guard_protected_valid_s3 <= guard_protected_valid_s2;
      guard_protected_time_s3 <= guard_protected_time_s2;
      guard_end_s3 <= guard_start_s2 + {24'd0, guard_duration_s2};
      guard_tt_end_s3 <= guard_tt_start_s2 + {24'd0, guard_tt_duration_s2};

      // stage 4: guard verdict
      guard_valid_s4 <= guard_valid_s3 && !hold_any;
      guard_queue_type_s4 <= guard_queue_type_s3;
      guard_end_s4 <= guard_end_s3;
      guard_tt_end_s4 <= guard_tt_end_s3;
      guard_pass_s4 <= IS_HOST || ((!guard_protected_valid_s3 || !guard_protected_end_diff_s3[LW-1]) && guard_window_ok_s3);
    end
  end

  // Word FIFO between buffer responses and the push side
  reg [BUF_WORD_W-1:0] word_fifo_data  [0:DEPTH-1];
  reg                  word_fifo_header[0:DEPTH-1];
  reg word_fifo_read, word_fifo_write;
  reg [1:0] word_fifo_count;
  reg [1:0] reads_outstanding;
  wire word_fifo_nonempty = word_fifo_count != 2'd0;
  wire word_fifo_space = ({1'b0, word_fifo_count} + {1'b0, reads_outstanding}) < DEPTH;
  reg word_fifo_push_header;
  reg word_fifo_write_header;
  reg [BUF_WORD_W-1:0] word_fifo_header_word;
  reg word_fifo_pop;

  // Frame engine
  localparam FRAME_IDLE = 2'd0;
  localparam FRAME_READ = 2'd1;
  localparam FRAME_WAIT = 2'd2;

  reg [1:0] frame_state;
  reg [CELL_W-1:0] frame_head;
  reg [CELL_W-1:0] frame_cell;
  reg frame_cell_ready;
  reg [5:0] frame_words;
  reg [5:0] frame_word;
  reg frame_race;

  reg push_busy;
  wire match = guard_valid_s4 && guard_queue_type_s4 == candidate_queue_type && candidate_valid && !hold_any;
  wire can_pick = frame_state == FRAME_IDLE && word_fifo_space && !release_valid && !hold_any;
  wire flush_drop = can_pick && tx_queue_flush && tt_not_empty && !word_fifo_nonempty && !push_busy;
  wire pick_pcf = can_pick && !tx_queue_flush && match && guard_pass_s4 && candidate_queue_type == QTYPE_PCF;
  wire pcf_undecided = candidate_valid && candidate_queue_type == QTYPE_PCF && !match;
  wire pick_tt = can_pick && !tx_queue_flush && !pick_pcf && !pcf_undecided && tt_ready_to_pick;
  wire want_queue = can_pick && !tx_queue_flush && match && guard_pass_s4 && (candidate_queue_type == QTYPE_PCF || !tt_not_empty);
  wire pick_queue = want_queue && pop_gnt;

  always @* begin
    pop_req   = want_queue;
    // a pop request implies guard_queue_type_s4 == candidate_queue_type; the register is closer to the pop
    pop_qtype = guard_queue_type_s4;
    tt_pop    = pick_tt || flush_drop;
  end

  // header of the picked frame
  wire [ QE_W-1:0] pick_entry = pick_tt ? tt_head_entry : candidate_entry;
  wire [LEN_W-1:0] pick_length = pick_entry[QE_LEN_LSB+:LEN_W];
  wire             pick_launch_enable = pick_tt && !IS_HOST;
  wire [     63:0] pick_header;
  assign pick_header[TXH_LAUNCH_LSB+:LAUNCH_W] = pick_launch_enable ? tt_head_launch : {LAUNCH_W{1'b0}};
  assign pick_header[TXH_LAUNCH_EN_BIT] = pick_launch_enable;
  assign pick_header[TXH_TAG_SET_BIT] = pick_entry[QE_TAG_SET_BIT];
  assign pick_header[TXH_TAG_KIND_BIT] = pick_entry[QE_TAG_KIND_BIT];
  assign pick_header[TXH_TC_ADD_BIT] = pick_entry[QE_TC_ADD_BIT];
  assign pick_header[TXH_VLAN_BIT] = pick_entry[QE_VLAN_BIT];
  assign pick_header[47:45] = 3'd0;
  assign pick_header[TXH_SRC_PORT_LSB+:PORT_W] = pick_entry[QE_SRC_PORT_LSB+:PORT_W];
  assign pick_header[TXH_REASON_LSB+:TXH_REASON_W] = pick_entry[QE_REASON_LSB+:2];
  assign pick_header[63:54] = 10'd0;

  wire picked = pick_tt || pick_queue;

  // A pick that may still lose the pop grant already loads the frame
  // registers and the header slot of the word FIFO, which are unused until
  // the pick is made, so the grant reaches only the state and pointers.
  wire pick_try = pick_tt || want_queue;

  // The end of a picked frame is written to projected_free one cycle after the
  // pick, so the pop grant does not reach its enable. The guard pipeline is
  // held then and reads no projected_free.
  reg projected_pick;
  reg [LW-1:0] projected_pick_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      projected_pick     <= 1'b0;
      projected_pick_end <= {LW{1'b0}};
    end else begin
      projected_pick     <= picked && !IS_HOST;
      projected_pick_end <= pick_tt ? guard_tt_end_s4 : guard_end_s4;
    end
  end

  always @* begin
    word_fifo_push_header  = picked;
    word_fifo_write_header = pick_try;
    word_fifo_header_word  = {{(BUF_WORD_W - 64 - LEN_W) {1'b0}}, pick_length, pick_header};
  end

  // reads
  assign rd_req   = frame_state == FRAME_READ && frame_cell_ready && word_fifo_space;
  assign rd_cell  = frame_cell;
  assign rd_half  = frame_word[0];
  assign rd_first = frame_word == 6'd0;
  assign rd_race  = frame_race;
  wire rd_take = rd_req && rd_gnt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_state       <= FRAME_IDLE;
      frame_head        <= {CELL_W{1'b0}};
      frame_cell        <= {CELL_W{1'b0}};
      frame_cell_ready  <= 1'b0;
      frame_words       <= 6'd0;
      frame_word        <= 6'd0;
      frame_race        <= 1'b0;
      reads_outstanding <= 2'd0;
      hold              <= {HOLD{1'b0}};
      projected_free    <= {LW{1'b0}};
      release_valid     <= 1'b0;
      release_data      <= {REL_W{1'b0}};
    end else begin
      hold <= {hold[HOLD-2:0], 1'b0};
      reads_outstanding <= reads_outstanding + {1'b0, rd_take} - {1'b0, resp_valid};

      // projected wire-free time never lags cluster time
      if (projected_pick) begin
        projected_free <= projected_pick_end;
      end else if (guard_free_now_diff[LW-1]) begin
        projected_free <= now;
      end

      if (release_valid && release_ack) begin
        release_valid <= 1'b0;
      end

      case (frame_state)
        FRAME_IDLE: begin
          if (flush_drop) begin
            release_valid <= 1'b1;
            release_data  <= {ONE_REF, tt_head_entry[QE_HEAD_LSB+:CELL_W]};
          end else if (pick_try) begin
            frame_head    <= pick_entry[QE_HEAD_LSB+:CELL_W];
            frame_cell    <= pick_entry[QE_HEAD_LSB+:CELL_W];
            frame_cell_ready <= 1'b1;
            frame_words   <= pick_length[LEN_W-1:5] + {5'd0, |pick_length[4:0]};
            frame_word    <= 6'd0;
            frame_race    <= !pick_tt && candidate_queue_type == QTYPE_RACE;
            if (picked) begin
              frame_state <= FRAME_READ;
              hold        <= {HOLD{1'b1}};
            end
          end
        end
        FRAME_READ: begin
          if (rd_take) begin
            frame_word <= frame_word + 1'b1;
            if (frame_word[0]) begin
              frame_cell_ready <= 1'b0;
            end
            if (frame_word + 1'b1 == frame_words) begin
              frame_state <= FRAME_WAIT;
            end
          end
          if (resp_valid && resp_half) begin
            frame_cell    <= resp_next;
            frame_cell_ready <= 1'b1;
          end
        end
        default: begin
          if (reads_outstanding == 2'd0 && !(rd_take) && !release_valid) begin
            frame_state   <= FRAME_IDLE;
            release_valid <= 1'b1;
            release_data  <= {ONE_REF, frame_head};
          end
        end
      endcase
    end
  end

  // Word FIFO storage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_fifo_read  <= 1'b0;
      word_fifo_write <= 1'b0;
      word_fifo_count <= 2'd0;
      for (i = 0; i < DEPTH; i = i + 1) begin
        word_fifo_data[i]   <= {BUF_WORD_W{1'b0}};
        word_fifo_header[i] <= 1'b0;
      end
    end else begin
      if (word_fifo_write_header || resp_valid) begin
        word_fifo_data[word_fifo_write] <= word_fifo_write_header ? word_fifo_header_word : resp_data;
        word_fifo_header[word_fifo_write] <= word_fifo_write_header;
      end
      if (word_fifo_push_header || resp_valid) begin
        word_fifo_write <= (DEPTH == 1) ? 1'b0 : ~word_fifo_write;
      end
      if (word_fifo_pop) begin
        word_fifo_read <= (DEPTH == 1) ? 1'b0 : ~word_fifo_read;
      end
      word_fifo_count <= word_fifo_count + {1'b0, word_fifo_push_header || resp_valid} - {1'b0, word_fifo_pop};
    end
  end

  // Push side
  wire [BUF_WORD_W-1:0] push_word;
  wire                  push_header;

  generate
    if (DEPTH == 1) begin : g_one_word
      assign push_word   = word_fifo_data[0];
      assign push_header = word_fifo_header[0];
    end else begin : g_words
      assign push_word   = word_fifo_data[word_fifo_read];
      assign push_header = word_fifo_header[word_fifo_read];
    end
  endgenerate
  reg [      1:0] push_beat;
  reg [LEN_W-1:0] push_left;
  reg [LEN_W-1:0] push_length;
  assign wire_length = ((push_length < PADDED_LEN) ? PADDED_LEN : push_length) + FCS_LEN;
  reg              push_cut;
  wire             push_last = push_left <= 8;
  wire             push_discard = tx_queue_flush || (push_cut && !push_header);
  wire [TXB_W-1:0] beat_header = {1'b0, 1'b1, 3'd0, push_word[63:0]};
  wire [     63:0] beat_word = push_word[push_beat*64+:64];
  wire [TXB_W-1:0] beat_data = {push_last, 1'b0, push_last ? push_left[2:0] : 3'd0, beat_word};
  wire             push_now = word_fifo_nonempty && !push_discard && tx_queue_ready;

  assign tx_queue_valid = word_fifo_nonempty && !push_discard;
  assign tx_queue_data  = push_header ? beat_header : beat_data;

  always @* begin
    push_busy = push_beat != 2'd0;
    word_fifo_pop = 1'b0;
    if (word_fifo_nonempty && (push_now || push_discard)) begin
      word_fifo_pop = push_header || push_last || push_beat == 2'd3;
    end
  end

  // Counter events
  reg push_ok;

  always @* begin
    push_ok = 1'b0;
    if (word_fifo_nonempty && (push_now || push_discard) && !push_header) begin
      if (push_last && !push_discard && !push_cut) begin
        push_ok = 1'b1;
      end
    end
  end

  wire header_dropped = word_fifo_nonempty && push_discard && push_header;
  wire [TX_ABORT_OWED_W-1:0] abort_added =
      {{(TX_ABORT_OWED_W - TX_LOST_W) {1'b0}}, tx_queue_lost_valid ? tx_queue_lost_count : {TX_LOST_W{1'b0}}} +
      {{(TX_ABORT_OWED_W - 1) {1'b0}}, flush_drop || header_dropped};
  reg [TX_ABORT_OWED_W-1:0] abort_owed;
  reg [TX_ABORT_QUIET_W-1:0] event_quiet;
  wire abort_report = abort_owed != 0 && event_quiet == TX_ABORT_QUIET && !push_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_owed  <= {TX_ABORT_OWED_W{1'b0}};
      event_quiet <= {TX_ABORT_QUIET_W{1'b0}};
    end else begin
      abort_owed <= abort_owed + abort_added - {{(TX_ABORT_OWED_W - 1) {1'b0}}, abort_report};
      if (push_ok || abort_report) begin
        event_quiet <= {TX_ABORT_QUIET_W{1'b0}};
      end else if (event_quiet != TX_ABORT_QUIET) begin
        event_quiet <= event_quiet + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_beat   <= 2'd0;
      push_left   <= {LEN_W{1'b0}};
      push_length    <= {LEN_W{1'b0}};
      push_cut    <= 1'b0;
      counter_event_valid <= 1'b0;
      counter_event_data  <= {CEV_W{1'b0}};
    end else begin
      counter_event_valid <= push_ok || abort_report;
      if (push_ok) begin
        counter_event_data <= {5'd0, (IS_HOST ? push_length : wire_length), PORT_INDEX, CEV_TX_OK};
      end else if (abort_report) begin
        counter_event_data <= {16'd0, PORT_INDEX, CEV_TX_ABORT};
      end
      if (word_fifo_nonempty && (push_now || push_discard)) begin
        if (push_header) begin
          push_length <= push_word[64+:LEN_W];
          push_left <= push_word[64+:LEN_W];
          push_beat <= 2'd0;
          push_cut <= push_discard;
        end else begin
          push_left <= push_left - BEAT_BYTES;
          push_beat <= (push_last) ? 2'd0 : push_beat + 1'b1;
          if (push_discard) begin
            push_cut <= 1'b1;
          end
        end
      end
    end
  end

endmodule
