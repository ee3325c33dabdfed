// Tracker entry waits: what each entry still waits for, and from whom.
// The directory decision sets the waits at the end of P3, answers from the other units and
// the tracker's own sends clear them, and a timeout closes the ones on outside agents. The
// timeout count of each entry runs here while it waits on an outside agent.
`include "vh_widths.vh"

module vh_trk_wait (
    input wire clk,
    input wire rst_n,

    // allocation
    input wire                            alloc_valid,
    input wire [           `VH_TRK_W-1:0] alloc_idx,
    input wire                            alloc_data,
    input wire [           `VH_TRK_N-1:0] ent_live,
    input wire [ `VH_TRK_N*`VH_GEN_W-1:0] ent_gen_flat,
    input wire [`VH_TRK_N*`VH_NODE_W-1:0] ent_src_flat,

    // decision for the request op in P3
    input wire                 upd_valid,
    input wire [`VH_TRK_W-1:0] upd_idx,
    input wire                 upd_replay,
    input wire                 dec_p3_wait_snoop,
    input wire                 dec_p3_wait_read,
    input wire                 dec_p3_read_memory,
    input wire                 dec_p3_read_buffer,
    input wire                 dec_p3_wait_write,
    input wire                 dec_p3_write_memory,
    input wire                 dec_p3_wait_ack,
    input wire                 dec_p3_fenced,
    input wire                 dec_p3_wait_sent,
    input wire                 dec_p3_arm_snoop,
    input wire                 dec_p3_arm_write,

    // answers
    input wire                      ing_rsp_valid,
    input wire [     `VH_RSP_W-1:0] ing_rsp_flit,
    input wire                      snp_trk_done_valid,
    input wire [     `VH_TRK_W-1:0] snp_trk_done_trk,
    input wire                      snp_trk_done_dhome,
    input wire                      snp_trk_done_lost,
    input wire [     `VH_TRK_N-1:0] snp_trk_unsent,
    input wire                      ing_dat_hint_valid,
    input wire [     `VH_TRK_W-1:0] ing_dat_hint_trk,
    input wire                      dbuf_trk_done_valid,
    input wire [     `VH_TRK_W-1:0] dbuf_trk_done_trk,
    input wire                      lld_trk_rd_done_valid,
    input wire [     `VH_TRK_W-1:0] lld_trk_rd_done_trk,
    input wire                      lld_wr_done_valid,
    input wire [     `VH_BUF_W-1:0] lld_wr_done_buf,
    input wire                      mem_trk_rd_done_valid,
    input wire [     `VH_TRK_W-1:0] mem_trk_rd_done_trk,
    input wire                      mem_trk_rd_taken_valid,
    input wire [     `VH_TRK_W-1:0] mem_trk_rd_taken_trk,
    input wire                      mem_trk_wr_done_valid,
    input wire [     `VH_TRK_W-1:0] mem_trk_wr_done_trk,
    input wire                      amo_trk_done_valid,
    input wire [     `VH_TRK_W-1:0] amo_trk_done_trk,
    input wire                      cmp_trk_sent_valid,
    input wire [     `VH_TRK_W-1:0] cmp_trk_sent_trk,
    input wire                      cmp_trk_rsp_sent_valid,
    input wire [     `VH_TRK_W-1:0] cmp_trk_rsp_sent_trk,
    input wire [`VH_TICK_DIV_W-1:0] cfg_tick_div,
    input wire [ `VH_TIMEOUT_W-1:0] cfg_timeout,

    // own work of the entry
    input wire [`VH_TRK_N-1:0] ent_need_pass,
    input wire [`VH_TRK_N-1:0] ent_in_pipe,
    input wire [`VH_TRK_N-1:0] ent_cdat_pend,
    input wire [`VH_TRK_N-1:0] ent_rsp_pend,
    input wire [`VH_TRK_N-1:0] ent_rsp_end,

    // sends of the entry
    input wire                 rsp_load,
    input wire [`VH_TRK_W-1:0] rsp_pick,
    input wire                 amo_valid,
    input wire [`VH_TRK_W-1:0] amo_pick,
    input wire                 amo_skip,
    input wire                 timeout_valid,
    input wire [`VH_TRK_W-1:0] timeout_pick,

    output wire [`VH_TRK_N-1:0] ent_wait_snp,
    output wire [`VH_TRK_N-1:0] ent_dat_wait,
    output wire [`VH_TRK_N-1:0] ent_closing,
    output wire [`VH_TRK_N-1:0] ent_wait_rd,
    output wire [`VH_TRK_N-1:0] ent_rd_mem,
    output wire [`VH_TRK_N-1:0] ent_rd_buf,
    output wire [`VH_TRK_N-1:0] ent_wait_wr,
    output wire [`VH_TRK_N-1:0] ent_wr_mem,
    output wire [`VH_TRK_N-1:0] ent_wait_ack,
    output wire [`VH_TRK_N-1:0] ent_wait_amo,
    output wire [`VH_TRK_N-1:0] ent_wait_sent,
    output wire [`VH_TRK_N-1:0] ent_wait_rsp_sent,
    output wire [`VH_TRK_N-1:0] ent_answered,
    output wire [`VH_TRK_N-1:0] ent_timeout_pending,
    output wire                 trk_tick,
    output wire                 trk_dbuf_tmo_valid,
    output wire [`VH_TRK_W-1:0] trk_dbuf_tmo_trk,

    // events
    output wire                  ev_ack_stray,
    output wire [`VH_NODE_W-1:0] ev_ack_node,
    output wire [`VH_HTID_W-1:0] ev_ack_htid
);

  // The shared include files define names for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  `include "vh_flit.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = 64;

  reg [N-1:0] e_wait_snp;
  reg [N-1:0] e_dat_wait;
  reg [N-1:0] e_closing;
  reg [N-1:0] e_wait_rd;
  reg [N-1:0] e_rd_mem;
  reg [N-1:0] e_rd_buf;
  reg [N-1:0] e_wait_wr;
  reg [N-1:0] e_wr_mem;
  reg [N-1:0] e_wait_ack;
  reg [N-1:0] e_wait_amo;
  reg [N-1:0] e_wait_sent;
  reg [N-1:0] e_wait_rsp_sent;
  // SnpResp wait closed by a timeout while its aborted job still runs
  reg [N-1:0] e_snp_closed;

  assign ent_wait_snp = e_wait_snp;
  assign ent_dat_wait = e_dat_wait;
  assign ent_closing = e_closing;
  assign ent_wait_rd = e_wait_rd;
  assign ent_rd_mem = e_rd_mem;
  assign ent_rd_buf = e_rd_buf;
  assign ent_wait_wr = e_wait_wr;
  assign ent_wr_mem = e_wr_mem;
  assign ent_wait_ack = e_wait_ack;
  assign ent_wait_amo = e_wait_amo;
  assign ent_wait_sent = e_wait_sent;
  assign ent_wait_rsp_sent = e_wait_rsp_sent;

  // CompAck match. Only the tracker's own requester may end its CompAck wait, so an
  // acknowledgement from any other node, an I/O agent included, is a stray.
  wire ack_in = ing_rsp_valid && (ing_rsp_flit[VH_RSP_OPC_LSB+:VH_RSP_OPC_W] == VH_RSP_COMP_ACK);
  wire [8:0] ack_htid = ing_rsp_flit[VH_RSP_HTID_LSB+:VH_HTID_W];
  wire [6:0] ack_node = ing_rsp_flit[VH_RSP_SRC_LSB+:VH_NODE_W];
  wire [5:0] ack_idx = ack_htid[5:0];

  // Matched per entry rather than through a mux on the htid, which keeps the answer that
  // restarts the timeout count short
  reg [N-1:0] ack_hit_vec;
  integer a;
  always @* begin
    for (a = 0; a < N; a = a + 1)
    ack_hit_vec[a] = ack_in && !ack_htid[VH_HTID_BI_BIT] && (ack_idx == a[5:0]) && ent_live[a] &&
        (ent_gen_flat[a*2+:2] == ack_htid[VH_HTID_GEN_LSB+:VH_GEN_W]) && e_wait_ack[a] &&
        (ent_src_flat[a*7+:7] == ack_node);
  end
  wire ack_hit = |ack_hit_vec;
  assign ev_ack_stray = ack_in && !ack_hit;
  assign ev_ack_node  = ack_node;
  assign ev_ack_htid  = ack_htid;

  // Waits on an outside agent. A wait opens only once the message it answers has left, so
  // the CompAck wait counts only when the entry has nothing of its own left to send or pass,
  // and nothing counts while the entry's own Comp, DBID response or CompData waits to leave
  // (for link credit, mostly), or while a snoop of its job waits for the SNP egress register.
  // The WrData wait then starts when the DBID response has left, and the SnpResp wait when
  // the last snoop has been picked.
  reg [N-1:0] own_held;
  reg [N-1:0] ack_open;
  reg [N-1:0] outside;
  integer i;
  always @* begin
    for (i = 0; i < N; i = i + 1) begin
      own_held[i] = ent_rsp_pend[i] || e_wait_rsp_sent[i] || ent_cdat_pend[i] ||
          (e_wait_snp[i] && snp_trk_unsent[i]);
      ack_open[i] = e_wait_ack[i] && !own_held[i] && !e_wait_sent[i] && !ent_rsp_end[i] &&
          !ent_need_pass[i] && !ent_in_pipe[i];
      outside[i] = !own_held[i] && ((e_wait_snp[i] && !e_snp_closed[i]) ||
          (e_dat_wait[i] && !e_closing[i]) || ack_open[i] || (e_wait_rd[i] && e_rd_mem[i]) ||
          (e_wait_wr[i] && e_wr_mem[i]));
    end
  end

  // SnpResp and data flits for a tracker, a cycle after the port
  wire [VH_HTID_W-1:0] hint_htid = ing_rsp_flit[VH_RSP_HTID_LSB+:VH_HTID_W];
  wire rsp_hint = ing_rsp_valid &&
      (ing_rsp_flit[VH_RSP_OPC_LSB+:VH_RSP_OPC_W] == VH_RSP_SNP_RESP) && !hint_htid[VH_HTID_BI_BIT];
  reg [N-1:0] hint_vec;
  integer t;
  always @* begin
    for (t = 0; t < N; t = t + 1)
    hint_vec[t] = (rsp_hint && (hint_htid[5:0] == t[5:0])) ||
        (ing_dat_hint_valid && (ing_dat_hint_trk == t[5:0]));
  end

  vh_trk_timer u_timer (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_tick_div(cfg_tick_div),
      .cfg_timeout(cfg_timeout),
      .alloc_valid(alloc_valid),
      .alloc_idx(alloc_idx),
      .ent_live(ent_live),
      .ent_outside(outside),
      .snp_trk_done_valid(snp_trk_done_valid),
      .snp_trk_done_trk(snp_trk_done_trk),
      .dbuf_trk_done_valid(dbuf_trk_done_valid),
      .dbuf_trk_done_trk(dbuf_trk_done_trk),
      .mem_trk_rd_done_valid(mem_trk_rd_done_valid),
      .mem_trk_rd_done_trk(mem_trk_rd_done_trk),
      .mem_trk_rd_taken_valid(mem_trk_rd_taken_valid),
      .mem_trk_rd_taken_trk(mem_trk_rd_taken_trk),
      .mem_trk_wr_done_valid(mem_trk_wr_done_valid),
      .mem_trk_wr_done_trk(mem_trk_wr_done_trk),
      .cmp_trk_sent_valid(cmp_trk_sent_valid),
      .cmp_trk_sent_trk(cmp_trk_sent_trk),
      .ack_hit(ack_hit_vec),
      .ent_hint(hint_vec),
      .timeout_valid(timeout_valid),
      .timeout_pick(timeout_pick),
      .trk_tick(trk_tick),
      .ent_answered(ent_answered),
      .ent_timeout_pending(ent_timeout_pending),
      .trk_dbuf_tmo_valid(trk_dbuf_tmo_valid),
      .trk_dbuf_tmo_trk(trk_dbuf_tmo_trk)
  );

  // Wait state
  integer e;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e_wait_snp <= {N{1'b0}};
      e_dat_wait <= {N{1'b0}};
      e_closing <= {N{1'b0}};
      e_wait_rd <= {N{1'b0}};
      e_rd_mem <= {N{1'b0}};
      e_rd_buf <= {N{1'b0}};
      e_wait_wr <= {N{1'b0}};
      e_wr_mem <= {N{1'b0}};
      e_wait_ack <= {N{1'b0}};
      e_wait_amo <= {N{1'b0}};
      e_wait_sent <= {N{1'b0}};
      e_wait_rsp_sent <= {N{1'b0}};
      e_snp_closed <= {N{1'b0}};
    end else begin
      for (e = 0; e < N; e = e + 1) begin
        if (alloc_valid && (alloc_idx == e[5:0])) begin
          // I/O writes and atomics take their data while they wait in the chain
          e_wait_snp[e] <= 1'b0;
          e_dat_wait[e] <= alloc_data;
          e_closing[e] <= 1'b0;
          e_wait_rd[e] <= 1'b0;
          e_rd_mem[e] <= 1'b0;
          e_rd_buf[e] <= 1'b0;
          e_wait_wr[e] <= 1'b0;
          e_wr_mem[e] <= 1'b0;
          e_wait_ack[e] <= 1'b0;
          e_wait_amo[e] <= 1'b0;
          e_wait_sent[e] <= 1'b0;
          e_wait_rsp_sent[e] <= 1'b0;
          e_snp_closed[e] <= 1'b0;
        end else if (ent_live[e]) begin
          // Decision at the end of P3
          if (upd_valid && (upd_idx == e[5:0]) && !upd_replay) begin
            if (dec_p3_wait_snoop) begin
              e_wait_snp[e]   <= 1'b1;
              e_snp_closed[e] <= 1'b0;
            end
            if (dec_p3_arm_snoop || dec_p3_arm_write) e_dat_wait[e] <= 1'b1;
            if (dec_p3_wait_read) begin
              e_wait_rd[e] <= 1'b1;
              e_rd_mem[e]  <= dec_p3_read_memory;
              e_rd_buf[e]  <= dec_p3_read_buffer;
            end
            if (dec_p3_wait_write) begin
              e_wait_wr[e] <= 1'b1;
              e_wr_mem[e]  <= dec_p3_write_memory;
            end
            if (dec_p3_wait_ack) e_wait_ack[e] <= 1'b1;
            // A fenced requester's CompAck is dropped at ingress
            else if (dec_p3_fenced) e_wait_ack[e] <= 1'b0;
            if (dec_p3_wait_sent) e_wait_sent[e] <= 1'b1;
          end

          // Answers
          if (snp_trk_done_valid && (snp_trk_done_trk == e[5:0]) && e_wait_snp[e]) begin
            e_wait_snp[e]   <= 1'b0;
            e_snp_closed[e] <= 1'b0;
            if (e_dat_wait[e] && !e_closing[e] && !snp_trk_done_dhome) e_dat_wait[e] <= 1'b0;
            // A fenced owner's data is closed at once, as a timeout would
            if (e_dat_wait[e] && !e_closing[e] && snp_trk_done_lost) e_closing[e] <= 1'b1;
          end
          if (dbuf_trk_done_valid && (dbuf_trk_done_trk == e[5:0]) && e_dat_wait[e]) begin
            e_dat_wait[e] <= 1'b0;
            e_closing[e]  <= 1'b0;
          end
          if (lld_trk_rd_done_valid && (lld_trk_rd_done_trk == e[5:0]) && e_wait_rd[e] &&
              !e_rd_mem[e])
            e_wait_rd[e] <= 1'b0;
          if (mem_trk_rd_done_valid && (mem_trk_rd_done_trk == e[5:0]) && e_wait_rd[e] &&
              e_rd_mem[e])
            e_wait_rd[e] <= 1'b0;
          // A streamed read is complete once its last beat is taken from R
          if (mem_trk_rd_taken_valid && (mem_trk_rd_taken_trk == e[5:0]) && e_wait_rd[e] &&
              e_rd_mem[e] && !e_rd_buf[e])
            e_wait_rd[e] <= 1'b0;
          if (lld_wr_done_valid && !lld_wr_done_buf[6] && (lld_wr_done_buf[5:0] == e[5:0]) &&
              e_wait_wr[e] && !e_wr_mem[e])
            e_wait_wr[e] <= 1'b0;
          if (mem_trk_wr_done_valid && (mem_trk_wr_done_trk == e[5:0]) && e_wait_wr[e] &&
              e_wr_mem[e])
            e_wait_wr[e] <= 1'b0;
          if (amo_trk_done_valid && (amo_trk_done_trk == e[5:0]) && e_wait_amo[e]) begin
            e_wait_amo[e]  <= 1'b0;
            e_wait_sent[e] <= 1'b1;
          end
          if (cmp_trk_sent_valid && (cmp_trk_sent_trk == e[5:0])) e_wait_sent[e] <= 1'b0;
          if (cmp_trk_rsp_sent_valid && (cmp_trk_rsp_sent_trk == e[5:0]))
            e_wait_rsp_sent[e] <= 1'b0;
          if (ack_hit_vec[e]) e_wait_ack[e] <= 1'b0;

          // Sends
          if (rsp_load && (rsp_pick == e[5:0])) e_wait_rsp_sent[e] <= 1'b1;
          if (amo_valid && (amo_pick == e[5:0])) begin
            if (amo_skip) e_wait_sent[e] <= 1'b1;
            else e_wait_amo[e] <= 1'b1;
          end

          // A timeout closes the outside waits
          if (timeout_valid && (timeout_pick == e[5:0])) begin
            // A requester that still gets data or a completion will still acknowledge it
            if (ack_open[e] && !(e_wait_snp[e] || e_dat_wait[e] || (e_wait_rd[e] && e_rd_mem[e])))
              e_wait_ack[e] <= 1'b0;
            // The buffer fills what never came with poisoned zeros and then reports done
            if (e_dat_wait[e] && !e_closing[e]) e_closing[e] <= 1'b1;
            // The aborted job still sends its last snoops and then reports
            if (e_wait_snp[e]) e_snp_closed[e] <= 1'b1;
            if (e_wait_rd[e] && e_rd_mem[e]) e_wait_rd[e] <= 1'b0;
            if (e_wait_wr[e] && e_wr_mem[e]) e_wait_wr[e] <= 1'b0;
          end
        end
      end
    end
  end

  wire unused_ok = &{1'b0, ing_rsp_flit, 1'b0};

endmodule
