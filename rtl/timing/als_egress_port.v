// Egress for one port. A four-stage guard pipeline checks the first
// waiting non-TT frame against the protected launch from its projected
// start on the wire; the frame engine then picks one frame at a time,
// reads its words through the buffer arbiter into a small word FIFO, and
// the push side turns header and words into transmit FIFO beats.
module als_egress_port #(
    parameter PORT = 0
) (
    clk,
    rst_n,
    now,
    now_start,
    prot_v,
    prot_t,
    cfg_shuffle,
    win_valid,
    win_start,
    win_end,
    queue_nonempty,
    q_head,
    pop_req,
    pop_qtype,
    pop_gnt,
    tt_push,
    tt_entry,
    tt_launch,
    tt_full,
    txq_valid,
    txq_ready,
    txq_data,
    txq_flush,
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
    rel_valid,
    rel_data,
    rel_ack,
    cev_valid,
    cev_data
);

  `include "als_params.vh"
  `include "als_frame.vh"
  `include "als_if.vh"
  `include "als_events.vh"
  `include "als_timing_tables.vh"

  input wire clk;
  input wire rst_n;
  // cluster time and the earliest guarded start, both registered by als_egress
  input wire [LAUNCH_W-1:0] now;
  input wire [LAUNCH_W-1:0] now_start;
  input wire prot_v;
  input wire [LAUNCH_W-1:0] prot_t;
  input wire cfg_shuffle;
  input wire win_valid;
  input wire [LAUNCH_W-1:0] win_start;
  input wire [LAUNCH_W-1:0] win_end;
  input wire [QTYPES-1:0] queue_nonempty;
  input wire [QTYPES*QE_W-1:0] q_head;
  output reg pop_req;
  output reg [QTYPE_W-1:0] pop_qtype;
  input wire pop_gnt;
  input wire tt_push;
  input wire [QE_W-1:0] tt_entry;
  input wire [LAUNCH_W-1:0] tt_launch;
  output wire tt_full;
  output wire txq_valid;
  input wire txq_ready;
  output wire [TXB_W-1:0] txq_data;
  input wire txq_flush;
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
  output reg rel_valid;
  output reg [REL_W-1:0] rel_data;
  input wire rel_ack;
  output reg cev_valid;
  output reg [CEV_W-1:0] cev_data;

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
  wire [LEN_W-1:0] wire_len;
  localparam [REF_COUNT_W-1:0] ONE_REF = 1;

  integer i;

  // TT launch requests
  reg [QE_W-1:0] tt_mem_e[0:EG_TTQ_DEPTH-1];
  reg [LW-1:0] tt_mem_l[0:EG_TTQ_DEPTH-1];
  reg [EG_TTQ_PTR_W-1:0] tt_rd, tt_wr;
  reg  [EG_TTQ_PTR_W:0] tt_count;
  wire                  tt_not_empty = tt_count != 0;
  wire [      QE_W-1:0] tt_head_entry = tt_mem_e[tt_rd];
  wire [        LW-1:0] tt_head_launch = tt_mem_l[tt_rd];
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
      tt_rd    <= {EG_TTQ_PTR_W{1'b0}};
      tt_wr    <= {EG_TTQ_PTR_W{1'b0}};
      tt_count <= {(EG_TTQ_PTR_W + 1) {1'b0}};
      tt_new   <= {HOLD{1'b0}};
      for (i = 0; i < EG_TTQ_DEPTH; i = i + 1) begin
        tt_mem_e[i] <= {QE_W{1'b0}};
        tt_mem_l[i] <= {LW{1'b0}};
      end
    end else begin
      if (tt_push) begin
        tt_mem_e[tt_wr] <= tt_entry;
        tt_mem_l[tt_wr] <= tt_launch;
        tt_wr <= tt_wr + 1'b1;
      end
      if (tt_pop) begin
        tt_rd <= tt_rd + 1'b1;
      end
      tt_count <= tt_count + {{EG_TTQ_PTR_W{1'b0}}, tt_push} - {{EG_TTQ_PTR_W{1'b0}}, tt_pop};
      tt_new   <= tt_head_moves ? {HOLD{1'b1}} : {tt_new[HOLD-2:0], 1'b0};
    end
  end

  // Candidate: first non-empty of PCF, race, RC, BE
  reg  [   HOLD-1:0] hold;
  wire               hold_any = |hold;
  reg                cand_v;
  reg  [QTYPE_W-1:0] cand_q;

  always @* begin
    cand_v = 1'b0;
    cand_q = QTYPE_BE;
    for (i = QTYPES - 1; i >= 0; i = i - 1) begin
      if (queue_nonempty[i]) begin
        cand_v = 1'b1;
        cand_q = i[QTYPE_W-1:0];
      end
    end
  end

  wire [QE_W-1:0] cand_e = q_head[cand_q*QE_W+:QE_W];

  // The guard charges the padded length, because the transmit MAC pads
  // short frames to 60 bytes and the wire stays busy for the padding.
  wire [LEN_W-1:0] cand_len = cand_e[QE_LEN_LSB+:LEN_W];
  wire [LEN_W-1:0] tt_head_len = tt_head_entry[QE_LEN_LSB+:LEN_W];
  // Below 60 means nothing above bit 5 and not 60 to 63. We write it out
  // because the plain compare left synthesis short of the margin elsewhere.
  wire cand_short = cand_len[LEN_W-1:6] == 0 && cand_len[5:2] != 4'hf;
  wire tt_head_short = tt_head_len[LEN_W-1:6] == 0 && tt_head_len[5:2] != 4'hf;
  wire [LEN_W-1:0] cand_wire_len = cand_short ? PADDED_LEN : cand_len;
  wire [LEN_W-1:0] tt_head_wire_len = tt_head_short ? PADDED_LEN : tt_head_len;

  // Guard pipeline
  reg [LW-1:0] proj_free;
  reg g1_v, g2_v, g3_v, g4_v;
  reg [QTYPE_W-1:0] g1_q, g2_q, g3_q, g4_q;
  reg [LEN_W-1:0] g1_len;
  reg [LEN_W-1:0] g1_tlen;
  reg [LW-1:0] g1_tt_launch;
  reg g1_prot_valid, g1_tt_valid, g2_prot_valid, g3_prot_valid;
  reg [LW-1:0] g1_prot_time, g2_prot_time, g3_prot_time;
  reg [LW-1:0] g2_start, g3_start;
  reg [LW-1:0] g2_tstart;
  reg [15:0] g2_dur, g2_tdur;
  reg [LW-1:0] g3_end, g3_tend, g4_end, g4_tend;
  reg g4_pass;

  wire [LW-1:0] guard_prot_tt_diff = g1_prot_time - g1_tt_launch;
  wire [LW-1:0] guard_free_now_diff = proj_free - now_start;
  wire [LW-1:0] guard_free_tt_diff = proj_free - g1_tt_launch;
  // wire time in ns, rounded up from the 16-bit fraction
  wire [31:0] dur_c_q16 = ({21'd0, g1_len} + {26'd0, OVERHEAD}) * {8'd0, BYTE_Q16};
  wire [31:0] dur_t_q16 = ({21'd0, g1_tlen} + {26'd0, OVERHEAD}) * {8'd0, BYTE_Q16};
  wire [15:0] dur_c = dur_c_q16[31:16] + {15'd0, |dur_c_q16[15:0]};
  wire [15:0] dur_t = dur_t_q16[31:16] + {15'd0, |dur_t_q16[15:0]};
  wire [LW-1:0] guard_prot_end_diff = g3_prot_time - g3_end;
  wire [LW-1:0] window_start_diff = win_start - g3_end;
  wire [LW-1:0] window_end_diff = g3_start - win_end;
  wire win_ok = cfg_shuffle || !win_valid || g3_q == QTYPE_PCF || !window_start_diff[LW-1] || !window_end_diff[LW-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g1_v          <= 1'b0;
      g2_v          <= 1'b0;
      g3_v          <= 1'b0;
      g4_v          <= 1'b0;
      g1_q          <= QTYPE_PCF;
      g2_q          <= QTYPE_PCF;
      g3_q          <= QTYPE_PCF;
      g4_q          <= QTYPE_PCF;
      g1_len        <= {LEN_W{1'b0}};
      g1_tlen       <= {LEN_W{1'b0}};
      g1_tt_launch  <= {LW{1'b0}};
      g1_prot_valid <= 1'b0;
      g1_tt_valid   <= 1'b0;
      g2_prot_valid <= 1'b0;
      g3_prot_valid <= 1'b0;
      g1_prot_time  <= {LW{1'b0}};
      g2_prot_time  <= {LW{1'b0}};
      g3_prot_time  <= {LW{1'b0}};
      g2_start      <= {LW{1'b0}};
      g3_start      <= {LW{1'b0}};
      g2_tstart     <= {LW{1'b0}};
      g2_dur        <= 16'd0;
      g2_tdur       <= 16'd0;
      g3_end        <= {LW{1'b0}};
      g3_tend       <= {LW{1'b0}};
      g4_end        <= {LW{1'b0}};
      g4_tend       <= {LW{1'b0}};
      g4_pass       <= 1'b0;
    end else begin
      // stage 1: candidate, protected launch and the waiting request
      g1_v <= cand_v && !hold_any;
      g1_q <= cand_q;
      g1_len <= cand_wire_len;
      g1_tlen <= tt_head_wire_len;
      g1_tt_launch <= tt_head_launch;
      g1_prot_valid <= prot_v;
      g1_tt_valid <= tt_not_empty;
      g1_prot_time <= prot_t;

      // stage 2: protected launch, projected start and wire time
      g2_v <= g1_v && !hold_any;
      g2_q <= g1_q;
      g2_prot_valid <= g1_prot_valid || g1_tt_valid;
      g2_prot_time     <= (g1_prot_valid && (!g1_tt_valid || guard_prot_tt_diff[LW-1])) ? g1_prot_time : g1_tt_launch;
      g2_start <= guard_free_now_diff[LW-1] ? now_start : proj_free;
      g2_tstart <= guard_free_tt_diff[LW-1] ? g1_tt_launch : proj_free;
      g2_dur <= dur_c;
      g2_tdur <= dur_t;

      // stage 3: projected end
      g3_v <= g2_v && !hold_any;
      g3_q <= g2_q;
      g3_prot_valid <= g2_prot_valid;
      g3_prot_time <= g2_prot_time;
      g3_start <= g2_start;
      g3_end <= g2_start + {24'd0, g2_dur};
      g3_tend <= g2_tstart + {24'd0, g2_tdur};

      // stage 4: guard verdict
      g4_v <= g3_v && !hold_any;
      g4_q <= g3_q;
      g4_end <= g3_end;
      g4_tend <= g3_tend;
      g4_pass <= IS_HOST || ((!g3_prot_valid || !guard_prot_end_diff[LW-1]) && win_ok);
    end
  end

  // Word FIFO between buffer responses and the push side
  reg [BUF_WORD_W-1:0] wf_data[0:DEPTH-1];
  reg                  wf_hdr [0:DEPTH-1];
  reg wf_rd, wf_wr;
  reg  [           1:0] wf_count;
  reg  [           1:0] rd_out;
  wire                  wf_ne = wf_count != 2'd0;
  wire                  wf_space = ({1'b0, wf_count} + {1'b0, rd_out}) < DEPTH;
  reg                   wf_push_hdr;
  reg                   wf_write_hdr;
  reg  [BUF_WORD_W-1:0] wf_hdr_word;
  reg                   wf_pop;

  // Frame engine
  localparam FE_IDLE = 2'd0;
  localparam FE_READ = 2'd1;
  localparam FE_WAIT = 2'd2;

  reg [1:0] fe_state;
  reg [CELL_W-1:0] fe_head;
  reg [CELL_W-1:0] fe_cell;
  reg fe_cell_ok;
  reg [5:0] fe_words;
  reg [5:0] fe_word;
  reg fe_race;

  reg push_busy;
  wire match = g4_v && g4_q == cand_q && cand_v && !hold_any;
  wire can_pick = fe_state == FE_IDLE && wf_space && !rel_valid && !hold_any;
  wire flush_drop = can_pick && txq_flush && tt_not_empty && !wf_ne && !push_busy;
  wire pick_pcf = can_pick && !txq_flush && match && g4_pass && cand_q == QTYPE_PCF;
  wire pcf_undecided = cand_v && cand_q == QTYPE_PCF && !match;
  wire pick_tt = can_pick && !txq_flush && !pick_pcf && !pcf_undecided && tt_ready_to_pick;
  wire want_q = can_pick && !txq_flush && match && g4_pass && (cand_q == QTYPE_PCF || !tt_not_empty);
  wire pick_q = want_q && pop_gnt;

  always @* begin
    pop_req   = want_q;
    // a pop request implies g4_q == cand_q; the register is closer to the pop
    pop_qtype = g4_q;
    tt_pop    = pick_tt || flush_drop;
  end

  // header of the picked frame
  wire [ QE_W-1:0] pick_entry = pick_tt ? tt_head_entry : cand_e;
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

  wire picked = pick_tt || pick_q;

  // A pick that may still lose the pop grant already loads the frame
  // registers and the header slot of the word FIFO, which are unused until
  // the pick is made, so the grant reaches only the state and pointers.
  wire pick_try = pick_tt || want_q;

  // The end of a picked frame is written to proj_free one cycle after the
  // pick, so the pop grant does not reach its enable. The guard pipeline is
  // held then and reads no proj_free.
  reg proj_pick;
  reg [LW-1:0] proj_pick_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      proj_pick     <= 1'b0;
      proj_pick_end <= {LW{1'b0}};
    end else begin
      proj_pick     <= picked && !IS_HOST;
      proj_pick_end <= pick_tt ? g4_tend : g4_end;
    end
  end

  always @* begin
    wf_push_hdr  = picked;
    wf_write_hdr = pick_try;
    wf_hdr_word  = {{(BUF_WORD_W - 64 - LEN_W) {1'b0}}, pick_length, pick_header};
  end

  // reads
  assign rd_req   = fe_state == FE_READ && fe_cell_ok && wf_space;
  assign rd_cell  = fe_cell;
  assign rd_half  = fe_word[0];
  assign rd_first = fe_word == 6'd0;
  assign rd_race  = fe_race;
  wire rd_take = rd_req && rd_gnt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_state   <= FE_IDLE;
      fe_head    <= {CELL_W{1'b0}};
      fe_cell    <= {CELL_W{1'b0}};
      fe_cell_ok <= 1'b0;
      fe_words   <= 6'd0;
      fe_word    <= 6'd0;
      fe_race    <= 1'b0;
      rd_out     <= 2'd0;
      hold       <= {HOLD{1'b0}};
      proj_free  <= {LW{1'b0}};
      rel_valid  <= 1'b0;
      rel_data   <= {REL_W{1'b0}};
    end else begin
      hold   <= {hold[HOLD-2:0], 1'b0};
      rd_out <= rd_out + {1'b0, rd_take} - {1'b0, resp_valid};

      // projected wire-free time never lags cluster time
      if (proj_pick) begin
        proj_free <= proj_pick_end;
      end else if (guard_free_now_diff[LW-1]) begin
        proj_free <= now;
      end

      if (rel_valid && rel_ack) begin
        rel_valid <= 1'b0;
      end

      case (fe_state)
        FE_IDLE: begin
          if (flush_drop) begin
            rel_valid <= 1'b1;
            rel_data  <= {ONE_REF, tt_head_entry[QE_HEAD_LSB+:CELL_W]};
          end else if (pick_try) begin
            fe_head    <= pick_entry[QE_HEAD_LSB+:CELL_W];
            fe_cell    <= pick_entry[QE_HEAD_LSB+:CELL_W];
            fe_cell_ok <= 1'b1;
            fe_words   <= pick_length[LEN_W-1:5] + {5'd0, |pick_length[4:0]};
            fe_word    <= 6'd0;
            fe_race    <= !pick_tt && cand_q == QTYPE_RACE;
            if (picked) begin
              fe_state <= FE_READ;
              hold     <= {HOLD{1'b1}};
            end
          end
        end
        FE_READ: begin
          if (rd_take) begin
            fe_word <= fe_word + 1'b1;
            if (fe_word[0]) begin
              fe_cell_ok <= 1'b0;
            end
            if (fe_word + 1'b1 == fe_words) begin
              fe_state <= FE_WAIT;
            end
          end
          if (resp_valid && resp_half) begin
            fe_cell    <= resp_next;
            fe_cell_ok <= 1'b1;
          end
        end
        default: begin
          if (rd_out == 2'd0 && !(rd_take) && !rel_valid) begin
            fe_state  <= FE_IDLE;
            rel_valid <= 1'b1;
            rel_data  <= {ONE_REF, fe_head};
          end
        end
      endcase
    end
  end

  // Word FIFO storage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wf_rd    <= 1'b0;
      wf_wr    <= 1'b0;
      wf_count <= 2'd0;
      for (i = 0; i < DEPTH; i = i + 1) begin
        wf_data[i] <= {BUF_WORD_W{1'b0}};
        wf_hdr[i]  <= 1'b0;
      end
    end else begin
      if (wf_write_hdr || resp_valid) begin
        wf_data[wf_wr] <= wf_write_hdr ? wf_hdr_word : resp_data;
        wf_hdr[wf_wr]  <= wf_write_hdr;
      end
      if (wf_push_hdr || resp_valid) begin
        wf_wr <= (DEPTH == 1) ? 1'b0 : ~wf_wr;
      end
      if (wf_pop) begin
        wf_rd <= (DEPTH == 1) ? 1'b0 : ~wf_rd;
      end
      wf_count <= wf_count + {1'b0, wf_push_hdr || resp_valid} - {1'b0, wf_pop};
    end
  end

  // Push side
  wire [BUF_WORD_W-1:0] ph_word;
  wire                  ph_hdr;

  generate
    if (DEPTH == 1) begin : g_one_word
      assign ph_word = wf_data[0];
      assign ph_hdr  = wf_hdr[0];
    end else begin : g_words
      assign ph_word = wf_data[wf_rd];
      assign ph_hdr  = wf_hdr[wf_rd];
    end
  endgenerate
  reg  [      1:0] ph_beat;
  reg  [LEN_W-1:0] ph_left;
  reg  [LEN_W-1:0] ph_len;
  assign wire_len = ((ph_len < PADDED_LEN) ? PADDED_LEN : ph_len) + FCS_LEN;
  reg              ph_cut;
  wire             ph_eof = ph_left <= 8;
  wire             ph_discard = txq_flush || (ph_cut && !ph_hdr);
  wire [TXB_W-1:0] beat_hdr = {1'b0, 1'b1, 3'd0, ph_word[63:0]};
  wire [     63:0] beat_word = ph_word[ph_beat*64+:64];
  wire [TXB_W-1:0] beat_dat = {ph_eof, 1'b0, ph_eof ? ph_left[2:0] : 3'd0, beat_word};
  wire             push_now = wf_ne && !ph_discard && txq_ready;

  assign txq_valid = wf_ne && !ph_discard;
  assign txq_data  = ph_hdr ? beat_hdr : beat_dat;

  always @* begin
    push_busy = ph_beat != 2'd0;
    wf_pop = 1'b0;
    if (wf_ne && (push_now || ph_discard)) begin
      wf_pop = ph_hdr || ph_eof || ph_beat == 2'd3;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ph_beat   <= 2'd0;
      ph_left   <= {LEN_W{1'b0}};
      ph_len    <= {LEN_W{1'b0}};
      ph_cut    <= 1'b0;
      cev_valid <= 1'b0;
      cev_data  <= {CEV_W{1'b0}};
    end else begin
      cev_valid <= 1'b0;
      if (flush_drop) begin
        cev_valid <= 1'b1;
        cev_data  <= {16'd0, PORT_INDEX, CEV_TX_ABORT};
      end
      if (wf_ne && (push_now || ph_discard)) begin
        if (ph_hdr) begin
          ph_len  <= ph_word[64+:LEN_W];
          ph_left <= ph_word[64+:LEN_W];
          ph_beat <= 2'd0;
          ph_cut  <= ph_discard;
          if (ph_discard) begin
            cev_valid <= 1'b1;
            cev_data  <= {16'd0, PORT_INDEX, CEV_TX_ABORT};
          end
        end else begin
          ph_left <= ph_left - BEAT_BYTES;
          ph_beat <= (ph_eof) ? 2'd0 : ph_beat + 1'b1;
          if (ph_discard) begin
            ph_cut <= 1'b1;
          end
          if (ph_eof && !ph_discard && !ph_cut) begin
            cev_valid <= 1'b1;
            cev_data  <= {5'd0, (IS_HOST ? ph_len : wire_len), PORT_INDEX, CEV_TX_OK};
          end
        end
      end
    end
  end

endmodule
