// Assertions on the commit stage: handshakes, and every sequence number at
// most once and in order on each port and copy kind
module als_rfilt_checker (
    input logic clk,
    input logic rst_n,
    input logic [10:0] cmq_valid,
    input logic [10:0] cmq_ready,
    input logic ref_valid,
    input logic ref_ready,
    input logic [32:0] ref_data,
    input logic rel_valid,
    input logic rel_ready,
    input logic [14:0] rel_data,
    input logic ttq_valid,
    input logic ttq_ready,
    input logic [76:0] ttq_data,
    input logic sev_valid,
    input logic sev_ready,
    input logic [10:0] cfg_port_es,
    // accepted copies, stage 1
    input logic accept_valid,
    input logic accept_resync,
    input logic [9:0] accept_flow,
    input logic [15:0] accept_seq,
    input logic [10:0] accept_head,
    // race copies granted, stage 2
    input logic [10:0] race_grant,
    input logic race_tt,
    input logic [10:0] race_head
);

  // Properties hold once a reset has been seen, because some simulators
  // start registers at random values before the first reset
  logic armed_rst_n = 1'b0;
  always @(posedge clk) if (!rst_n) armed_rst_n <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !armed_rst_n);

  // handshakes
  a_ref_stable :
  assert property (ref_valid && !ref_ready |=> ref_valid && $stable(ref_data));
  a_rel_stable :
  assert property (rel_valid && !rel_ready |=> rel_valid && $stable(rel_data));
  a_ttq_stable :
  assert property (ttq_valid && !ttq_ready |=> ttq_valid && $stable(ttq_data));
  a_cmq_ready_valid :
  assert property ((cmq_ready & ~cmq_valid) == 11'd0);
  a_cmq_one :
  assert property ($onehot0(cmq_ready));
  a_sev_ready_valid :
  assert property (sev_ready |-> sev_valid);

  // sequence numbers per flow, port and kind
  int unsigned frame_flow[int];
  int unsigned frame_seq[int];
  int unsigned frame_epoch[int];
  int unsigned flow_epoch[int];
  int unsigned last_seq[longint];

  function automatic int unsigned epoch_of(int unsigned flow);
    return flow_epoch.exists(flow) ? flow_epoch[flow] : 0;
  endfunction

  function automatic longint key(int unsigned flow, int unsigned port, bit tt_kind);
    bit kind = cfg_port_es[port] ? 1'b0 : tt_kind;
    return {epoch_of(flow), flow[9:0], port[3:0], kind};
  endfunction

  function automatic void deliver(int unsigned head, int unsigned port, bit tt_kind);
    longint k;
    int unsigned diff;
    if (!frame_flow.exists(head)) return;
    if (frame_epoch[head] != epoch_of(frame_flow[head])) return;
    k = key(frame_flow[head], port, tt_kind);
    if (last_seq.exists(k)) begin
      diff = (frame_seq[head] - last_seq[k]) & 16'hFFFF;
      a_seq_order :
      assert (diff != 0 && diff < 32768)
      else
        $error(
            "flow %0d port %0d: sequence %0d after %0d",
            frame_flow[head],
            port,
            frame_seq[head],
            last_seq[k]
        );
    end
    last_seq[k] = frame_seq[head];
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (accept_valid) begin
        if (accept_resync) flow_epoch[accept_flow] = epoch_of(accept_flow) + 1;
        frame_flow[accept_head]  = accept_flow;
        frame_seq[accept_head]   = accept_seq;
        frame_epoch[accept_head] = epoch_of(accept_flow);
      end
      if (race_tt) begin
        for (int p = 0; p < 11; p++) if (race_grant[p]) deliver(race_head, p, 1'b0);
      end
      if (ttq_valid && ttq_ready) deliver(ttq_data[14:4], ttq_data[3:0], 1'b1);
    end
  end

endmodule

bind als_rfilt als_rfilt_checker u_rfilt_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .cmq_valid    (cmq_valid),
    .cmq_ready    (cmq_ready),
    .ref_valid    (ref_valid),
    .ref_ready    (ref_ready),
    .ref_data     (ref_data),
    .rel_valid    (rel_valid),
    .rel_ready    (rel_ready),
    .rel_data     (rel_data),
    .ttq_valid    (ttq_valid),
    .ttq_ready    (ttq_ready),
    .ttq_data     (ttq_data),
    .sev_valid    (sev_valid),
    .sev_ready    (sev_ready),
    .cfg_port_es  (cfg_port_es),
    .accept_valid (s1_commit & n_accept_tt & u_judge.c_rtag),
    .accept_resync(!u_judge.w_sync),
    .accept_flow  (s1_flow),
    .accept_seq   (u_judge.c_seq),
    .accept_head  (u_judge.c_head),
    .race_grant   (s2_grant),
    .race_tt      (s2_commit & (s2_qtype == 2'd1)),
    .race_head    (s2_entry[10:0])
);
