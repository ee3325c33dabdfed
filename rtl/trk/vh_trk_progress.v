// Tracker entry progress: the step of each entry, whether it needs a pass or is in the
// pipeline, its replay backoff, and the results that later passes read. The decision at the
// end of P3 sets the next step and what the entry waits for (vh_trk_wait), answers and send
// picks move it on, and a free returns it with its generation stepped. The readiness terms
// tell P0 and the send picks which entries may go.
`include "vh_widths.vh"

module vh_trk_progress (
    input wire clk,
    input wire rst_n,

    // allocation and issue
    input wire                 alloc_valid,
    input wire [`VH_TRK_W-1:0] alloc_idx,
    input wire                 alloc_byp,
    input wire [`VH_TRK_N-1:0] cam_wait,
    input wire [`VH_TRK_N-1:0] cam_succ_atomic,
    input wire                 issue_valid,
    input wire [`VH_TRK_W-1:0] issue_idx,

    // decision for the request op in P3
    input wire                  upd_valid,
    input wire [ `VH_TRK_W-1:0] upd_idx,
    input wire                  upd_replay,
    input wire                  upd_park,
    input wire [`VH_STEP_W-1:0] dec_p3_step,
    input wire                  dec_p3_pass,

    // wait setup
    input wire                            alloc_data,
    input wire [`VH_TRK_N*`VH_NODE_W-1:0] ent_src_flat,
    input wire                            dec_p3_wait_snoop,
    input wire                            dec_p3_wait_read,
    input wire                            dec_p3_read_memory,
    input wire                            dec_p3_read_buffer,
    input wire                            dec_p3_wait_write,
    input wire                            dec_p3_write_memory,
    input wire                            dec_p3_wait_ack,
    input wire                            dec_p3_fenced,
    input wire                            dec_p3_wait_sent,
    input wire                            dec_p3_arm_snoop,
    input wire                            dec_p3_arm_write,

    // pending sends
    input wire [`VH_TRK_N-1:0] ent_amo_pend,
    input wire [`VH_TRK_N-1:0] ent_cdat_pend,
    input wire [`VH_TRK_N-1:0] ent_rsp_pend,
    input wire [`VH_TRK_N-1:0] ent_rsp_end,
    input wire [`VH_TRK_N-1:0] ent_arm_req,
    input wire [`VH_TRK_N-1:0] ent_hdr_rewrite,
    input wire [`VH_TRK_N*`VH_REQ_OPC_W-1:0] ent_opc_flat,

    // answers
    input wire                 ing_rsp_valid,
    input wire [`VH_RSP_W-1:0] ing_rsp_flit,
    input wire                 snp_trk_done_valid,
    input wire [`VH_TRK_W-1:0] snp_trk_done_trk,
    input wire                 snp_trk_done_dhome,
    input wire                 snp_trk_done_lost,
    input wire [`VH_TRK_N-1:0] snp_trk_unsent,
    input wire                 ing_dat_hint_valid,
    input wire [`VH_TRK_W-1:0] ing_dat_hint_trk,
    input wire                 dbuf_trk_done_valid,
    input wire [`VH_TRK_W-1:0] dbuf_trk_done_trk,
    input wire                 dbuf_trk_done_inval,
    input wire                 lld_trk_rd_done_valid,
    input wire [`VH_TRK_W-1:0] lld_trk_rd_done_trk,
    input wire                 lld_trk_rd_done_refetch,
    input wire                 lld_wr_done_valid,
    input wire [`VH_BUF_W-1:0] lld_wr_done_buf,
    input wire                 mem_trk_rd_done_valid,
    input wire [`VH_TRK_W-1:0] mem_trk_rd_done_trk,
    input wire                 mem_trk_rd_taken_valid,
    input wire [`VH_TRK_W-1:0] mem_trk_rd_taken_trk,
    input wire                 mem_trk_wr_done_valid,
    input wire [`VH_TRK_W-1:0] mem_trk_wr_done_trk,
    input wire                 mem_trk_wr_done_err,
    input wire                 amo_trk_done_valid,
    input wire [`VH_TRK_W-1:0] amo_trk_done_trk,
    input wire                 amo_trk_done_wrote,
    input wire                 cmp_trk_sent_valid,
    input wire [`VH_TRK_W-1:0] cmp_trk_sent_trk,
    input wire                 cmp_trk_rsp_sent_valid,
    input wire [`VH_TRK_W-1:0] cmp_trk_rsp_sent_trk,

    input wire [`VH_TICK_DIV_W-1:0] cfg_tick_div,
    input wire [ `VH_TIMEOUT_W-1:0] cfg_timeout,

    // send picks
    input wire                 rsp_load,
    input wire [`VH_TRK_W-1:0] rsp_pick,
    input wire                 free_valid,
    input wire [`VH_TRK_W-1:0] free_idx,
    input wire                 leave_valid,
    input wire [`VH_TRK_W-1:0] leave_idx,
    input wire                 amo_valid,
    input wire [`VH_TRK_W-1:0] amo_pick,
    input wire                 amo_skip,
    input wire                 timeout_valid,
    input wire [`VH_TRK_W-1:0] timeout_pick,

    // waits and timeouts
    output wire [ `VH_TRK_N-1:0] ent_wait_snp,
    output wire [ `VH_TRK_N-1:0] ent_dat_wait,
    output wire [ `VH_TRK_N-1:0] ent_closing,
    output wire [ `VH_TRK_N-1:0] ent_wait_rd,
    output wire [ `VH_TRK_N-1:0] ent_rd_mem,
    output wire [ `VH_TRK_N-1:0] ent_rd_buf,
    output wire [ `VH_TRK_N-1:0] ent_wait_wr,
    output wire [ `VH_TRK_N-1:0] ent_wr_mem,
    output wire [ `VH_TRK_N-1:0] ent_wait_amo,
    output wire [ `VH_TRK_N-1:0] ent_wait_sent,
    output wire [ `VH_TRK_N-1:0] ent_answered,
    output wire [ `VH_TRK_N-1:0] ent_timeout_pending,
    output wire                  trk_tick,
    output wire                  trk_dbuf_tmo_valid,
    output wire [ `VH_TRK_W-1:0] trk_dbuf_tmo_trk,
    output wire                  ev_ack_stray,
    output wire [`VH_NODE_W-1:0] ev_ack_node,
    output wire [`VH_HTID_W-1:0] ev_ack_htid,

    // readiness
    output wire [`VH_TRK_N-1:0] ent_ready,
    output wire [`VH_TRK_N-1:0] ent_amo_ready,
    output wire [`VH_TRK_N-1:0] ent_wait_ready,
    output wire [`VH_TRK_N-1:0] ent_handoff_ready,
    output wire [`VH_TRK_N-1:0] ent_live,
    output wire [`VH_TRK_N-1:0] ent_owned,
    output wire [`VH_TRK_N-1:0] ent_need_pass,
    output wire [`VH_TRK_N-1:0] ent_in_pipe,
    output wire [`VH_TRK_N-1:0] ent_blocked,
    output wire [`VH_TRK_N-1:0] ent_amo_now,
    output wire [`VH_TRK_N-1:0] send_amo_req,
    output wire [`VH_TRK_N-1:0] send_free_req,
    output wire [`VH_TRK_N-1:0] send_leave_req,

    // kept results
    output wire [          `VH_TRK_N-1:0] ent_read_missing,
    output wire [`VH_TRK_N*`VH_GEN_W-1:0] ent_gen_flat,
    input  wire [          `VH_TRK_W-1:0] view_idx,
    output wire [          `VH_GEN_W-1:0] ent_p2_generation,
    output wire [         `VH_STEP_W-1:0] ent_p2_step,
    output wire                           ent_p2_data_invalid,
    output wire                           ent_p2_data_missing,
    output wire                           ent_p2_atomic_wrote
);

  // The shared include files define names for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  `include "vh_flit.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = 64;
  localparam [1:0] STEP_LOOKUP = 2'd0;
  localparam [1:0] STEP_COMMIT = 2'd1;
  localparam [1:0] STEP_FINAL = 2'd2;
  localparam [1:0] STEP_REFETCH = 2'd3;
  localparam [4:0] PARK_WAIT = 5'd31;

  // Waits
  wire [N-1:0] e_wait_snp;
  wire [N-1:0] e_dat_wait;
  wire [N-1:0] e_closing;
  wire [N-1:0] e_wait_rd;
  wire [N-1:0] e_rd_mem;
  wire [N-1:0] e_rd_buf;
  wire [N-1:0] e_wait_wr;
  wire [N-1:0] e_wr_mem;
  wire [N-1:0] e_wait_ack;
  wire [N-1:0] e_wait_amo;
  wire [N-1:0] e_wait_sent;
  wire [N-1:0] e_wait_rsp_sent;
  wire [N-1:0] answered;
  wire [N-1:0] e_tmo_pend;

  // Progress
  reg [N-1:0] e_valid;
  reg [1:0] e_gen[0:N-1];
  reg [1:0] e_step[0:N-1];
  reg [N-1:0] e_need_pass;
  reg [N-1:0] e_in_pipe;
  reg [N-1:0] e_released;
  reg [4:0] e_backoff[0:N-1];
  reg [1:0] e_replay_cnt[0:N-1];

  // Results kept for later passes
  reg [N-1:0] e_data_invalid;
  reg [N-1:0] e_data_missing;
  reg [N-1:0] e_read_missing;
  reg [N-1:0] e_amo_wrote;

  // Entry terms
  reg [N-1:0] blocked;
  reg [N-1:0] ready;
  reg [N-1:0] amo_ready;
  reg [N-1:0] wait_ready;
  reg [N-1:0] handoff_ready;
  reg [N-1:0] amo_cand;
  reg [N-1:0] free_cand;
  reg [N-1:0] leave_cand;
  integer i;
  // Answers arriving now count at once on the atomic chain path: a read may start the ALU
  // and a finished write may free in the same cycle. The pool readiness is built from
  // registers alone, because the P0 choice behind it fills the cycle. An atomic whose ALU
  // result arrives now may still issue its final pass at once, through its own P0 port.
  reg [N-1:0] rd_now;
  reg [N-1:0] wr_now;
  reg [N-1:0] amo_now;
  reg [N-1:0] blocked_now;
  always @* begin
    for (i = 0; i < N; i = i + 1) begin
      rd_now[i] = e_wait_rd[i] && !((lld_trk_rd_done_valid && (lld_trk_rd_done_trk == i[5:0]) &&
          !e_rd_mem[i] && !lld_trk_rd_done_refetch) || (mem_trk_rd_done_valid &&
          (mem_trk_rd_done_trk == i[5:0]) && e_rd_mem[i]));
      wr_now[i] = e_wait_wr[i] && !((lld_wr_done_valid && !lld_wr_done_buf[6] &&
          (lld_wr_done_buf[5:0] == i[5:0]) && !e_wr_mem[i]) || (mem_trk_wr_done_valid &&
          (mem_trk_wr_done_trk == i[5:0]) && e_wr_mem[i]));
      amo_now[i] = amo_trk_done_valid && (amo_trk_done_trk == i[5:0]) && e_wait_amo[i];
      blocked[i] = e_wait_snp[i] || e_dat_wait[i] || e_wait_rd[i] || e_wait_amo[i] ||
          ent_arm_req[i];
      blocked_now[i] = e_wait_snp[i] || e_dat_wait[i] || rd_now[i] || e_wait_amo[i] ||
          ent_arm_req[i];
      ready[i] = e_valid[i] && !cam_wait[i] && !e_in_pipe[i] && (e_backoff[i] == 5'd0) &&
          !e_tmo_pend[i] && e_need_pass[i] && !blocked[i];
      wait_ready[i] = e_valid[i] && !e_in_pipe[i] && (e_backoff[i] == 5'd0) && !e_tmo_pend[i] &&
          e_need_pass[i] && !blocked[i];
      amo_ready[i] = e_valid[i] && !cam_wait[i] && !e_in_pipe[i] && (e_backoff[i] == 5'd0) &&
          !e_tmo_pend[i] && e_wait_amo[i] && !e_wait_snp[i] && !e_dat_wait[i] && !e_wait_rd[i] &&
          !ent_arm_req[i];
      amo_cand[i] = e_valid[i] && ent_amo_pend[i] && !blocked_now[i] && !e_need_pass[i] &&
          !e_in_pipe[i] && !e_tmo_pend[i];
      free_cand[i] = e_valid[i] && e_released[i] && !cam_wait[i] && !e_need_pass[i] &&
          !e_in_pipe[i] && !blocked[i] && !wr_now[i] && !e_wait_ack[i] && !e_wait_sent[i] &&
          !ent_amo_pend[i] && !ent_cdat_pend[i] && !ent_rsp_pend[i] && !ent_rsp_end[i] &&
          !ent_hdr_rewrite[i] && !e_tmo_pend[i] && (e_backoff[i] == 5'd0) && !e_wait_rsp_sent[i];
    end
  end

  // The line passes to the successor once only array writes remain, because the data array
  // keeps the order of its commands per bank. The completion flit must have left for egress
  // first, on its own channel, or the successor's snoops and completions could pass it at the
  // ports. A report of the flit leaving counts in its own cycle.
  //
  // An atomic followed by another atomic hands the line on as soon as its final pass has
  // left P3, with its CompData still to go. The successor then holds its own CompData until
  // that one has left (vh_trk), so completions keep line order at the ports. Its snoops may
  // still pass the CompData. They reach only cores that kept the line or never answered, and
  // a far atomic's CompData hands no copy of the line to anyone. A read could not be held
  // that way, because its data may stream from the LLC or come from a snoopee.
  reg [N-1:0] sent_now;
  reg [N-1:0] chain_early;
  always @* begin
    for (i = 0; i < N; i = i + 1) begin
      sent_now[i] = !(e_wait_sent[i] && !(cmp_trk_sent_valid && (cmp_trk_sent_trk == i[5:0]))) &&
          !(e_wait_rsp_sent[i] && !(cmp_trk_rsp_sent_valid && (cmp_trk_rsp_sent_trk == i[5:0])));
      chain_early[i] = cam_succ_atomic[i] && (ent_opc_flat[i*5+:5] >= VH_REQ_ATOM_ADD) &&
          (ent_opc_flat[i*5+:5] <= VH_REQ_ATOM_UMAX) && (e_step[i] == STEP_FINAL) &&
          e_wait_sent[i] && !e_wait_rsp_sent[i];
      leave_cand[i] = e_valid[i] && !e_released[i] && !cam_wait[i] && !e_need_pass[i] &&
          !e_in_pipe[i] && !blocked[i] && !e_wait_ack[i] && !(e_wait_wr[i] && e_wr_mem[i]) &&
          !ent_amo_pend[i] && !ent_rsp_end[i] && !ent_hdr_rewrite[i] && !e_tmo_pend[i] &&
          ((sent_now[i] && !ent_cdat_pend[i]) || chain_early[i]) && !ent_rsp_pend[i] &&
          (e_backoff[i] == 5'd0);
      handoff_ready[i] = e_valid[i] && !e_released[i] && !cam_wait[i] && !e_need_pass[i] &&
          !e_in_pipe[i] && !blocked[i] && !e_wait_ack[i] && !(e_wait_wr[i] && e_wr_mem[i]) &&
          !ent_amo_pend[i] && !ent_rsp_end[i] && !ent_hdr_rewrite[i] && !e_tmo_pend[i] &&
          e_wait_sent[i] && !e_wait_rsp_sent[i] && !ent_cdat_pend[i] && !ent_rsp_pend[i] &&
          (e_backoff[i] == 5'd0);
    end
  end

  assign ent_ready = ready;
  assign ent_amo_ready = amo_ready;
  assign ent_wait_ready = wait_ready;
  assign ent_handoff_ready = handoff_ready;
  assign ent_live = e_valid;
  assign ent_owned = e_valid & ~e_released;

  assign ent_wait_snp = e_wait_snp;
  assign ent_dat_wait = e_dat_wait;
  assign ent_closing = e_closing;
  assign ent_wait_rd = e_wait_rd;
  assign ent_rd_mem = e_rd_mem;
  assign ent_rd_buf = e_rd_buf;
  assign ent_wait_wr = e_wait_wr;
  assign ent_wr_mem = e_wr_mem;
  assign ent_wait_amo = e_wait_amo;
  assign ent_wait_sent = e_wait_sent;
  assign ent_answered = answered;
  assign ent_timeout_pending = e_tmo_pend;

  assign ent_need_pass = e_need_pass;
  assign ent_in_pipe = e_in_pipe;
  assign ent_blocked = blocked;
  assign ent_amo_now = amo_now;
  assign send_amo_req = amo_cand;
  assign send_free_req = free_cand;
  assign send_leave_req = leave_cand;
  assign ent_read_missing = e_read_missing;

  genvar gi;
  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_gen_flat
      assign ent_gen_flat[gi*2+:2] = e_gen[gi];
    end
  endgenerate

  // Waits and timeouts
  vh_trk_wait u_wait (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(alloc_valid),
      .alloc_idx(alloc_idx),
      .alloc_data(alloc_data),
      .ent_live(e_valid),
      .ent_gen_flat(ent_gen_flat),
      .ent_src_flat(ent_src_flat),
      .upd_valid(upd_valid),
      .upd_idx(upd_idx),
      .upd_replay(upd_replay),
      .dec_p3_wait_snoop(dec_p3_wait_snoop),
      .dec_p3_wait_read(dec_p3_wait_read),
      .dec_p3_read_memory(dec_p3_read_memory),
      .dec_p3_read_buffer(dec_p3_read_buffer),
      .dec_p3_wait_write(dec_p3_wait_write),
      .dec_p3_write_memory(dec_p3_write_memory),
      .dec_p3_wait_ack(dec_p3_wait_ack),
      .dec_p3_fenced(dec_p3_fenced),
      .dec_p3_wait_sent(dec_p3_wait_sent),
      .dec_p3_arm_snoop(dec_p3_arm_snoop),
      .dec_p3_arm_write(dec_p3_arm_write),
      .ing_rsp_valid(ing_rsp_valid),
      .ing_rsp_flit(ing_rsp_flit),
      .snp_trk_done_valid(snp_trk_done_valid),
      .snp_trk_done_trk(snp_trk_done_trk),
      .snp_trk_done_dhome(snp_trk_done_dhome),
      .snp_trk_done_lost(snp_trk_done_lost),
      .snp_trk_unsent(snp_trk_unsent),
      .ing_dat_hint_valid(ing_dat_hint_valid),
      .ing_dat_hint_trk(ing_dat_hint_trk),
      .dbuf_trk_done_valid(dbuf_trk_done_valid),
      .dbuf_trk_done_trk(dbuf_trk_done_trk),
      .lld_trk_rd_done_valid(lld_trk_rd_done_valid),
      .lld_trk_rd_done_trk(lld_trk_rd_done_trk),
      .lld_wr_done_valid(lld_wr_done_valid),
      .lld_wr_done_buf(lld_wr_done_buf),
      .mem_trk_rd_done_valid(mem_trk_rd_done_valid),
      .mem_trk_rd_done_trk(mem_trk_rd_done_trk),
      .mem_trk_rd_taken_valid(mem_trk_rd_taken_valid),
      .mem_trk_rd_taken_trk(mem_trk_rd_taken_trk),
      .mem_trk_wr_done_valid(mem_trk_wr_done_valid),
      .mem_trk_wr_done_trk(mem_trk_wr_done_trk),
      .amo_trk_done_valid(amo_trk_done_valid),
      .amo_trk_done_trk(amo_trk_done_trk),
      .cmp_trk_sent_valid(cmp_trk_sent_valid),
      .cmp_trk_sent_trk(cmp_trk_sent_trk),
      .cmp_trk_rsp_sent_valid(cmp_trk_rsp_sent_valid),
      .cmp_trk_rsp_sent_trk(cmp_trk_rsp_sent_trk),
      .cfg_tick_div(cfg_tick_div),
      .cfg_timeout(cfg_timeout),
      .ent_need_pass(e_need_pass),
      .ent_in_pipe(e_in_pipe),
      .ent_cdat_pend(ent_cdat_pend),
      .ent_rsp_pend(ent_rsp_pend),
      .ent_rsp_end(ent_rsp_end),
      .rsp_load(rsp_load),
      .rsp_pick(rsp_pick),
      .amo_valid(amo_valid),
      .amo_pick(amo_pick),
      .amo_skip(amo_skip),
      .timeout_valid(timeout_valid),
      .timeout_pick(timeout_pick),
      .ent_wait_snp(e_wait_snp),
      .ent_dat_wait(e_dat_wait),
      .ent_closing(e_closing),
      .ent_wait_rd(e_wait_rd),
      .ent_rd_mem(e_rd_mem),
      .ent_rd_buf(e_rd_buf),
      .ent_wait_wr(e_wait_wr),
      .ent_wr_mem(e_wr_mem),
      .ent_wait_ack(e_wait_ack),
      .ent_wait_amo(e_wait_amo),
      .ent_wait_sent(e_wait_sent),
      .ent_wait_rsp_sent(e_wait_rsp_sent),
      .ent_answered(answered),
      .ent_timeout_pending(e_tmo_pend),
      .trk_tick(trk_tick),
      .trk_dbuf_tmo_valid(trk_dbuf_tmo_valid),
      .trk_dbuf_tmo_trk(trk_dbuf_tmo_trk),
      .ev_ack_stray(ev_ack_stray),
      .ev_ack_node(ev_ack_node),
      .ev_ack_htid(ev_ack_htid)
  );

  // CleanShareds whose memory write took a B error pass again before their Comp, which then
  // carries DERR. So do those whose wait for the B the timeout closed, because a late B error
  // would find an owner still holding the only good copy clean after the tracker has gone.
  // This covers the write of an owner's data and that of a dirty LLC line.
  reg [N-1:0] clean_berr;
  always @* begin
    for (i = 0; i < N; i = i + 1)
    clean_berr[i] = ((mem_trk_wr_done_valid && mem_trk_wr_done_err &&
        (mem_trk_wr_done_trk == i[5:0])) || (timeout_valid && (timeout_pick == i[5:0]))) &&
        e_wait_wr[i] && e_wr_mem[i] &&
        ((e_step[i] == STEP_COMMIT) || (e_step[i] == STEP_LOOKUP)) &&
        (ent_opc_flat[i*5+:5] == VH_REQ_CLEAN_SHARED);
  end

  // Entry state
  integer e;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e_valid <= {N{1'b0}};
      e_need_pass <= {N{1'b0}};
      e_in_pipe <= {N{1'b0}};
      e_released <= {N{1'b0}};
      e_data_invalid <= {N{1'b0}};
      e_data_missing <= {N{1'b0}};
      e_read_missing <= {N{1'b0}};
      e_amo_wrote <= {N{1'b0}};
      for (e = 0; e < N; e = e + 1) begin
        e_gen[e] <= 2'd0;
        e_step[e] <= STEP_LOOKUP;
        e_backoff[e] <= 5'd0;
        e_replay_cnt[e] <= 2'd0;
      end
    end else begin
      for (e = 0; e < N; e = e + 1) begin
        if (alloc_valid && (alloc_idx == e[5:0])) begin
          // New transaction
          e_valid[e] <= 1'b1;
          e_step[e] <= STEP_LOOKUP;
          e_need_pass[e] <= !alloc_byp;
          e_in_pipe[e] <= alloc_byp;
          e_released[e] <= 1'b0;
          e_backoff[e] <= 5'd0;
          e_replay_cnt[e] <= 2'd0;
          e_data_invalid[e] <= 1'b0;
          e_data_missing[e] <= 1'b0;
          e_read_missing[e] <= 1'b0;
          e_amo_wrote[e] <= 1'b0;
        end else if (e_valid[e]) begin
          if (issue_valid && (issue_idx == e[5:0])) begin
            e_in_pipe[e]   <= 1'b1;
            e_need_pass[e] <= 1'b0;
          end

          if (e_backoff[e] != 5'd0) e_backoff[e] <= e_backoff[e] - 1'b1;

          // Decision at the end of P3
          if (upd_valid && (upd_idx == e[5:0])) begin
            e_in_pipe[e] <= 1'b0;
            if (upd_replay) begin
              e_need_pass[e]  <= 1'b1;
              e_replay_cnt[e] <= (e_replay_cnt[e] == 2'd3) ? 2'd3 : e_replay_cnt[e] + 1'b1;
              if (upd_park) e_backoff[e] <= PARK_WAIT;
              else
                case (e_replay_cnt[e])
                  2'd0: e_backoff[e] <= 5'd3;
                  2'd1: e_backoff[e] <= 5'd7;
                  2'd2: e_backoff[e] <= 5'd15;
                  default: e_backoff[e] <= 5'd31;
                endcase
            end else begin
              e_replay_cnt[e] <= 2'd0;
              e_step[e] <= dec_p3_step;
              e_need_pass[e] <= dec_p3_pass;
            end
          end

          // Answers
          if (dbuf_trk_done_valid && (dbuf_trk_done_trk == e[5:0]) && e_dat_wait[e])
            e_data_invalid[e] <= dbuf_trk_done_inval;
          if (lld_trk_rd_done_valid && (lld_trk_rd_done_trk == e[5:0]) && e_wait_rd[e] &&
              !e_rd_mem[e] && lld_trk_rd_done_refetch) begin
            e_need_pass[e] <= 1'b1;
            e_step[e] <= STEP_REFETCH;
          end
          if (clean_berr[e]) begin
            e_need_pass[e] <= 1'b1;
            e_step[e] <= STEP_FINAL;
          end
          if (amo_trk_done_valid && (amo_trk_done_trk == e[5:0]) && e_wait_amo[e]) begin
            e_amo_wrote[e] <= amo_trk_done_wrote;
            e_need_pass[e] <= !(issue_valid && (issue_idx == e[5:0]));
            e_step[e] <= STEP_FINAL;
          end

          // An atomic whose line never came skips the ALU, writes nothing and goes to its
          // final pass
          if (amo_valid && (amo_pick == e[5:0]) && amo_skip) begin
            e_need_pass[e] <= 1'b1;
            e_step[e] <= STEP_FINAL;
          end

          // A fenced owner's data is missing at once
          if (snp_trk_done_valid && (snp_trk_done_trk == e[5:0]) && snp_trk_done_lost &&
              e_dat_wait[e] && !e_closing[e])
            e_data_missing[e] <= 1'b1;

          // Close whatever is outstanding
          if (timeout_valid && (timeout_pick == e[5:0])) begin
            if (e_dat_wait[e] && !e_closing[e]) e_data_missing[e] <= 1'b1;
            if (e_wait_rd[e] && e_rd_mem[e]) e_read_missing[e] <= 1'b1;
          end

          if (leave_valid && (leave_idx == e[5:0])) e_released[e] <= 1'b1;
          if (free_valid && (free_idx == e[5:0])) begin
            e_valid[e] <= 1'b0;
            e_gen[e]   <= e_gen[e] + 1'b1;
          end
        end
      end
    end
  end

  // View for the op in P2
  assign ent_p2_generation = e_gen[view_idx];
  assign ent_p2_step = e_step[view_idx];
  assign ent_p2_data_invalid = e_data_invalid[view_idx];
  assign ent_p2_data_missing = e_data_missing[view_idx];
  assign ent_p2_atomic_wrote = e_amo_wrote[view_idx];

endmodule
