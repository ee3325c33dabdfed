// Tracker entries: progress through the passes and the results kept for later passes.
// The directory decision sets an entry's next pass at the end of P3, vh_trk_wait follows what
// the entry still waits for, and vh_trk_pend holds what it still has to send. An entry frees
// once it needs no pass, waits for nothing and has nothing left to send.
`include "vh_widths.vh"

module vh_trk_seq #(
    parameter SET_W = 10
) (
    input wire clk,
    input wire rst_n,

    // allocation
    input wire                      alloc_valid,
    input wire [     `VH_TRK_W-1:0] alloc_idx,
    input wire [ `VH_REQ_OPC_W-1:0] alloc_opc,
    input wire [    `VH_NODE_W-1:0] alloc_src,
    input wire [     `VH_TXN_W-1:0] alloc_txnid,
    input wire [`VH_REQ_SIZE_W-1:0] alloc_size,
    input wire [      `VH_PA_W-1:0] alloc_addr,
    input wire                      alloc_byp,
    input wire [     `VH_TRK_N-1:0] cam_wait,

    // issue from the pool
    input wire                 issue_valid,
    input wire [`VH_TRK_W-1:0] issue_idx,

    output wire [           `VH_TRK_N-1:0] ent_ready,
    output wire [           `VH_TRK_N-1:0] ent_amo_ready,
    output wire [           `VH_TRK_N-1:0] ent_wait_ready,
    output wire [           `VH_TRK_N-1:0] ent_handoff_ready,
    input  wire                            handoff_valid,
    input  wire [           `VH_TRK_W-1:0] handoff_idx,
    output wire [           `VH_TRK_N-1:0] ent_live,
    output wire [           `VH_TRK_N-1:0] ent_owned,
    output wire [ `VH_TRK_N*`VH_SLA_W-1:0] ent_sla_flat,
    output wire [`VH_TRK_N*`VH_NODE_W-1:0] ent_src_flat,

    // view of one entry for the op in P2
    input  wire [    `VH_TRK_W-1:0] view_idx,
    output wire [`VH_REQ_OPC_W-1:0] ent_p2_opcode,
    output wire [   `VH_NODE_W-1:0] ent_p2_source,
    output wire [    `VH_TXN_W-1:0] ent_p2_txnid,
    output wire [     `VH_PA_W-1:0] ent_p2_address,
    output wire [    `VH_GEN_W-1:0] ent_p2_generation,
    output wire [   `VH_STEP_W-1:0] ent_p2_step,
    output wire                     ent_p2_mark_forward,
    output wire                     ent_p2_mark_read_unique,
    output wire [   `VH_CORE_W-1:0] ent_p2_snoop_target,
    output wire [   `VH_CORE_N-1:0] ent_p2_keep_sharers,
    output wire                     ent_p2_owner_valid,
    output wire [   `VH_CORE_W-1:0] ent_p2_owner,
    output wire                     ent_p2_owner_dirty,
    output wire                     ent_p2_forwarded,
    output wire                     ent_p2_data_home,
    output wire                     ent_p2_passed_dirty,
    output wire                     ent_p2_data_invalid,
    output wire                     ent_p2_data_missing,
    output wire                     ent_p2_snoop_lost,
    output wire                     ent_p2_read_buffer,
    output wire                     ent_p2_atomic_wrote,
    output wire [   `VH_RESP_W-1:0] ent_p2_header_state,
    output wire [    `VH_ERR_W-1:0] ent_p2_header_error,

    // decision for the request op in P3
    input wire                     upd_valid,
    input wire [    `VH_TRK_W-1:0] upd_idx,
    input wire                     upd_replay,
    input wire                     upd_park,
    input wire [   `VH_STEP_W-1:0] dec_p3_step,
    input wire                     dec_p3_pass,
    input wire                     dec_p3_wait_snoop,
    input wire                     dec_p3_wait_read,
    input wire                     dec_p3_read_memory,
    input wire                     dec_p3_read_buffer,
    input wire                     dec_p3_wait_write,
    input wire                     dec_p3_write_memory,
    input wire                     dec_p3_wait_ack,
    input wire                     dec_p3_wait_sent,
    input wire                     dec_p3_atomic,
    input wire                     dec_p3_comp_data,
    input wire                     dec_p3_comp_data_source,
    input wire                     dec_p3_comp_data_poison,
    input wire                     dec_p3_response,
    input wire                     dec_p3_response_end,
    input wire [`VH_RSP_OPC_W-1:0] dec_p3_response_opcode,
    input wire [   `VH_RESP_W-1:0] dec_p3_response_state,
    input wire [    `VH_ERR_W-1:0] dec_p3_response_error,
    input wire                     dec_p3_mark_forward,
    input wire                     dec_p3_mark_read_unique,
    input wire [   `VH_CORE_W-1:0] dec_p3_snoop_target,
    input wire [ `VH_PIN_OP_W-1:0] dec_p3_pin_sf,
    input wire [ `VH_PIN_OP_W-1:0] dec_p3_pin_llt,
    input wire [    `VH_WAY_W-1:0] sf_p3_way,
    input wire [    `VH_WAY_W-1:0] llt_p3_way,
    input wire                     dec_p3_arm_snoop,
    input wire                     dec_p3_arm_write,
    input wire [   `VH_NODE_W-1:0] dec_p3_arm_node,
    input wire                     dec_p3_header_valid,
    input wire [   `VH_RESP_W-1:0] dec_p3_header_state,
    input wire [    `VH_ERR_W-1:0] dec_p3_header_error,

    // pinned ways for the op in P1, registered into P2
    input  wire                 p1_valid,
    input  wire [    SET_W-1:0] p1_set,
    output wire [`VH_WAY_N-1:0] dir_p2_pin_sf,
    output wire [`VH_WAY_N-1:0] dir_p2_pin_llt,

    // answers
    input wire                      ing_rsp_valid,
    input wire [     `VH_RSP_W-1:0] ing_rsp_flit,
    input wire                      snp_trk_done_valid,
    input wire [     `VH_TRK_W-1:0] snp_trk_done_trk,
    input wire [    `VH_CORE_N-1:0] snp_trk_done_keep_vec,
    input wire                      snp_trk_done_owner_valid,
    input wire [    `VH_CORE_W-1:0] snp_trk_done_owner,
    input wire                      snp_trk_done_owner_dirty,
    input wire                      snp_trk_done_fwd,
    input wire                      snp_trk_done_dhome,
    input wire                      snp_trk_done_pdirty,
    input wire [     `VH_TRK_N-1:0] snp_trk_owed,
    input wire                      dbuf_trk_done_valid,
    input wire [     `VH_TRK_W-1:0] dbuf_trk_done_trk,
    input wire                      dbuf_trk_done_inval,
    input wire                      lld_trk_rd_done_valid,
    input wire [     `VH_TRK_W-1:0] lld_trk_rd_done_trk,
    input wire                      lld_trk_rd_done_refetch,
    input wire                      lld_wr_done_valid,
    input wire [     `VH_BUF_W-1:0] lld_wr_done_buf,
    input wire                      mem_trk_rd_done_valid,
    input wire [     `VH_TRK_W-1:0] mem_trk_rd_done_trk,
    input wire                      mem_trk_wr_done_valid,
    input wire [     `VH_TRK_W-1:0] mem_trk_wr_done_trk,
    input wire                      mem_trk_wr_done_err,
    input wire                      mem_trk_rd_dirty_valid,
    input wire [     `VH_TRK_W-1:0] mem_trk_rd_dirty_trk,
    input wire                      amo_trk_done_valid,
    input wire [     `VH_TRK_W-1:0] amo_trk_done_trk,
    input wire                      amo_trk_done_wrote,
    input wire                      cmp_trk_sent_valid,
    input wire [     `VH_TRK_W-1:0] cmp_trk_sent_trk,
    input wire                      cmp_trk_rsp_sent_valid,
    input wire [     `VH_TRK_W-1:0] cmp_trk_rsp_sent_trk,
    input wire                      cmp_trk_rsp_ready,
    input wire                      cmp_trk_dat_ready,
    input wire [`VH_TICK_DIV_W-1:0] cfg_tick_div,
    input wire [ `VH_TIMEOUT_W-1:0] cfg_timeout,

    // free
    output wire                 leave_valid,
    output wire [`VH_TRK_W-1:0] leave_idx,
    output wire                 trk_arb_free_valid,
    output wire [`VH_TRK_W-1:0] trk_arb_free_idx,
    output wire                 trk_mem_free_valid,
    output wire [`VH_TRK_W-1:0] trk_mem_free_idx,

    // sent by the tracker itself
    output wire                      trk_cmp_rsp_valid,
    output wire [ `VH_RSP_OPC_W-1:0] trk_cmp_rsp_opc,
    output wire [    `VH_NODE_W-1:0] trk_cmp_rsp_tgt,
    output wire [     `VH_TXN_W-1:0] trk_cmp_rsp_txnid,
    output wire [    `VH_HTID_W-1:0] trk_cmp_rsp_htid,
    output wire [    `VH_RESP_W-1:0] trk_cmp_rsp_resp,
    output wire [     `VH_ERR_W-1:0] trk_cmp_rsp_err,
    output wire                      trk_cmp_hdr_valid,
    output wire [     `VH_TRK_W-1:0] trk_cmp_hdr_trk,
    output wire [    `VH_NODE_W-1:0] trk_cmp_hdr_tgt,
    output wire [     `VH_TXN_W-1:0] trk_cmp_hdr_txnid,
    output wire [    `VH_HTID_W-1:0] trk_cmp_hdr_htid,
    output wire [    `VH_RESP_W-1:0] trk_cmp_hdr_resp,
    output wire [     `VH_ERR_W-1:0] trk_cmp_hdr_err,
    output wire                      trk_cmp_dat_valid,
    output wire [     `VH_TRK_W-1:0] trk_cmp_dat_trk,
    output wire                      trk_cmp_dat_src,
    output wire                      trk_cmp_dat_poison,
    output wire                      trk_dbuf_arm_valid,
    output wire [     `VH_TRK_W-1:0] trk_dbuf_arm_trk,
    output wire [     `VH_GEN_W-1:0] trk_dbuf_arm_gen,
    output wire [`VH_ARM_KIND_W-1:0] trk_dbuf_arm_kind,
    output wire [    `VH_NODE_W-1:0] trk_dbuf_arm_node,
    output wire                      trk_dbuf_clr_valid,
    output wire [     `VH_TRK_W-1:0] trk_dbuf_clr_trk,
    output wire                      trk_dbuf_close_valid,
    output wire [     `VH_TRK_W-1:0] trk_dbuf_close_trk,
    output wire                      trk_amo_valid,
    output wire [     `VH_TRK_W-1:0] trk_amo_trk,
    output wire [ `VH_REQ_OPC_W-1:0] trk_amo_opc,
    output wire [`VH_REQ_SIZE_W-1:0] trk_amo_size,
    output wire [  `VH_OFFSET_W-1:0] trk_amo_offset,
    output wire                      trk_mem_detach_valid,
    output wire [     `VH_TRK_W-1:0] trk_mem_detach_trk,
    output wire                      trk_snp_abort_valid,
    output wire [     `VH_TRK_W-1:0] trk_snp_abort_trk,
    output wire                      trk_tick,

    // events
    output wire                  ev_ack_stray,
    output wire [`VH_NODE_W-1:0] ev_ack_node,
    output wire [`VH_HTID_W-1:0] ev_ack_htid,
    output wire                  ev_tmo,
    output wire [ `VH_TRK_W-1:0] ev_tmo_idx,
    output wire [  `VH_PA_W-1:0] ev_tmo_addr,
    output wire [`VH_NODE_W-1:0] ev_tmo_node,
    output wire [   `VH_TRK_W:0] trk_perf_busy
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

  // Progress
  reg [N-1:0] e_valid;
  reg [1:0] e_gen[0:N-1];
  reg [1:0] e_step[0:N-1];
  reg [N-1:0] e_need_pass;
  reg [N-1:0] e_in_pipe;
  reg [N-1:0] e_released;
  reg [4:0] e_backoff[0:N-1];
  reg [1:0] e_replay_cnt[0:N-1];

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

  // Pending sends
  wire [N-1:0] e_amo_pend;
  wire [N-1:0] e_cdat_pend;
  wire [N-1:0] e_rsp_pend;
  wire [N-1:0] e_rsp_end;
  wire [N-1:0] e_arm_req;
  wire [N-1:0] e_hdr_rewrite;

  // Results kept for later passes
  reg [N-1:0] e_data_invalid;
  reg [N-1:0] e_data_missing;
  reg [N-1:0] e_read_missing;
  reg [N-1:0] e_amo_wrote;

  // Timeout
  wire [N-1:0] e_tmo_pend;

  // Request class at allocation
  wire alloc_wns = (alloc_opc == VH_REQ_WR_NOSNP_FULL) || (alloc_opc == VH_REQ_WR_NOSNP_PTL);
  wire alloc_amo = (alloc_opc >= VH_REQ_ATOM_ADD) && (alloc_opc <= VH_REQ_ATOM_UMAX);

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
      blocked[i] = e_wait_snp[i] || e_dat_wait[i] || e_wait_rd[i] || e_wait_amo[i] || e_arm_req[i];
      blocked_now[i] = e_wait_snp[i] || e_dat_wait[i] || rd_now[i] || e_wait_amo[i] || e_arm_req[i];
      ready[i] = e_valid[i] && !cam_wait[i] && !e_in_pipe[i] && (e_backoff[i] == 5'd0) &&
          !e_tmo_pend[i] && e_need_pass[i] && !blocked[i];
      wait_ready[i] = e_valid[i] && !e_in_pipe[i] && (e_backoff[i] == 5'd0) && !e_tmo_pend[i] &&
          e_need_pass[i] && !blocked[i];
      amo_ready[i] = e_valid[i] && !cam_wait[i] && !e_in_pipe[i] && (e_backoff[i] == 5'd0) &&
          !e_tmo_pend[i] && e_wait_amo[i] && !e_wait_snp[i] && !e_dat_wait[i] && !e_wait_rd[i] &&
          !e_arm_req[i];
      amo_cand[i] = e_valid[i] && e_amo_pend[i] && !blocked_now[i] && !e_need_pass[i] &&
          !e_in_pipe[i] && !e_tmo_pend[i];
      free_cand[i] = e_valid[i] && e_released[i] && !cam_wait[i] && !e_need_pass[i] &&
          !e_in_pipe[i] && !blocked[i] && !wr_now[i] && !e_wait_ack[i] && !e_wait_sent[i] &&
          !e_amo_pend[i] && !e_cdat_pend[i] && !e_rsp_pend[i] && !e_rsp_end[i] &&
          !e_hdr_rewrite[i] && !e_tmo_pend[i] && (e_backoff[i] == 5'd0) && !e_wait_rsp_sent[i];
    end
  end

  // The line passes to the successor once only array writes remain, because the data array
  // keeps the order of its commands per bank. The completion flit must have left for egress
  // first, on its own channel, or the successor's snoops and completions could pass it at the
  // ports. A report of the flit leaving counts in its own cycle, which keeps an atomic chain
  // step short.
  reg [N-1:0] sent_now;
  always @* begin
    for (i = 0; i < N; i = i + 1) begin
      sent_now[i] = !(e_wait_sent[i] && !(cmp_trk_sent_valid && (cmp_trk_sent_trk == i[5:0]))) &&
          !(e_wait_rsp_sent[i] && !(cmp_trk_rsp_sent_valid && (cmp_trk_rsp_sent_trk == i[5:0])));
      leave_cand[i] = e_valid[i] && !e_released[i] && !cam_wait[i] && !e_need_pass[i] &&
          !e_in_pipe[i] && !blocked[i] && !e_wait_ack[i] && !(e_wait_wr[i] && e_wr_mem[i]) &&
          !e_amo_pend[i] && !e_rsp_end[i] && !e_hdr_rewrite[i] && !e_tmo_pend[i] && sent_now[i] &&
          !e_cdat_pend[i] && !e_rsp_pend[i] && (e_backoff[i] == 5'd0);
      handoff_ready[i] = e_valid[i] && !e_released[i] && !cam_wait[i] && !e_need_pass[i] &&
          !e_in_pipe[i] && !blocked[i] && !e_wait_ack[i] && !(e_wait_wr[i] && e_wr_mem[i]) &&
          !e_amo_pend[i] && !e_rsp_end[i] && !e_hdr_rewrite[i] && !e_tmo_pend[i] &&
          e_wait_sent[i] && !e_wait_rsp_sent[i] && !e_cdat_pend[i] && !e_rsp_pend[i] &&
          (e_backoff[i] == 5'd0);
    end
  end

  assign ent_ready = ready;
  assign ent_amo_ready = amo_ready;
  assign ent_wait_ready = wait_ready;
  assign ent_handoff_ready = handoff_ready;
  assign ent_live = e_valid;
  assign ent_owned = e_valid & ~e_released;

  // One pick per cycle for each kind of send
  wire            free_any;
  wire [     5:0] free_pick;
  wire            rsp_load;
  wire [     5:0] rsp_pick;
  wire            amo_any;
  wire [     5:0] amo_pick;
  wire            amo_skip;
  wire            tmo_any;
  wire [     5:0] tmo_pick;

  wire [64*2-1:0] ent_gen_flat;

  genvar gi;
  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_gen_flat
      assign ent_gen_flat[gi*2+:2] = e_gen[gi];
    end
  endgenerate

  // Waits and timeouts
  wire [N-1:0] answered;

  vh_trk_wait u_wait (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(alloc_valid),
      .alloc_idx(alloc_idx),
      .alloc_data(alloc_wns || alloc_amo),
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
      .dec_p3_wait_sent(dec_p3_wait_sent),
      .dec_p3_arm_snoop(dec_p3_arm_snoop),
      .dec_p3_arm_write(dec_p3_arm_write),
      .ing_rsp_valid(ing_rsp_valid),
      .ing_rsp_flit(ing_rsp_flit),
      .snp_trk_done_valid(snp_trk_done_valid),
      .snp_trk_done_trk(snp_trk_done_trk),
      .snp_trk_done_dhome(snp_trk_done_dhome),
      .dbuf_trk_done_valid(dbuf_trk_done_valid),
      .dbuf_trk_done_trk(dbuf_trk_done_trk),
      .lld_trk_rd_done_valid(lld_trk_rd_done_valid),
      .lld_trk_rd_done_trk(lld_trk_rd_done_trk),
      .lld_wr_done_valid(lld_wr_done_valid),
      .lld_wr_done_buf(lld_wr_done_buf),
      .mem_trk_rd_done_valid(mem_trk_rd_done_valid),
      .mem_trk_rd_done_trk(mem_trk_rd_done_trk),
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
      .rsp_load(rsp_load),
      .rsp_pick(rsp_pick),
      .amo_valid(amo_any),
      .amo_pick(amo_pick),
      .amo_skip(amo_skip),
      .timeout_valid(tmo_any),
      .timeout_pick(tmo_pick),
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
      .ev_ack_stray(ev_ack_stray),
      .ev_ack_node(ev_ack_node),
      .ev_ack_htid(ev_ack_htid)
  );

  // Request fields and kept results
  wire [64*8-1:0] ent_txnid_flat;
  wire [64*5-1:0] ent_opc_flat;
  wire [64*3-1:0] ent_size_flat;
  wire [64*6-1:0] ent_offset_flat;

  vh_trk_address u_address (
      .clk(clk),
      .alloc_valid(alloc_valid),
      .alloc_idx(alloc_idx),
      .alloc_addr(alloc_addr),
      .ent_sla_flat(ent_sla_flat),
      .ent_offset_flat(ent_offset_flat),
      .timeout_pick(tmo_pick),
      .timeout_address(ev_tmo_addr),
      .view_idx(view_idx),
      .ent_p2_address(ent_p2_address)
  );

  vh_trk_request u_request (
      .clk(clk),
      .alloc_valid(alloc_valid),
      .alloc_idx(alloc_idx),
      .alloc_opc(alloc_opc),
      .alloc_src(alloc_src),
      .alloc_txnid(alloc_txnid),
      .alloc_size(alloc_size),
      .ent_src_flat(ent_src_flat),
      .ent_txnid_flat(ent_txnid_flat),
      .ent_opc_flat(ent_opc_flat),
      .ent_size_flat(ent_size_flat),
      .timeout_pick(tmo_pick),
      .timeout_node(ev_tmo_node),
      .view_idx(view_idx),
      .ent_p2_opcode(ent_p2_opcode),
      .ent_p2_source(ent_p2_source),
      .ent_p2_txnid(ent_p2_txnid)
  );

  vh_trk_result u_result (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(alloc_valid),
      .alloc_idx(alloc_idx),
      .ent_live(e_valid),
      .upd_valid(upd_valid),
      .upd_idx(upd_idx),
      .upd_replay(upd_replay),
      .dec_p3_mark_forward(dec_p3_mark_forward),
      .dec_p3_mark_read_unique(dec_p3_mark_read_unique),
      .dec_p3_snoop_target(dec_p3_snoop_target),
      .ent_wait_snoop(e_wait_snp),
      .snp_trk_done_valid(snp_trk_done_valid),
      .snp_trk_done_trk(snp_trk_done_trk),
      .snp_trk_done_keep_vec(snp_trk_done_keep_vec),
      .snp_trk_done_owner_valid(snp_trk_done_owner_valid),
      .snp_trk_done_owner(snp_trk_done_owner),
      .snp_trk_done_owner_dirty(snp_trk_done_owner_dirty),
      .snp_trk_done_fwd(snp_trk_done_fwd),
      .snp_trk_done_dhome(snp_trk_done_dhome),
      .snp_trk_done_pdirty(snp_trk_done_pdirty),
      .timeout_valid(tmo_any),
      .timeout_pick(tmo_pick),
      .view_idx(view_idx),
      .ent_p2_mark_forward(ent_p2_mark_forward),
      .ent_p2_mark_read_unique(ent_p2_mark_read_unique),
      .ent_p2_snoop_target(ent_p2_snoop_target),
      .ent_p2_keep_sharers(ent_p2_keep_sharers),
      .ent_p2_owner_valid(ent_p2_owner_valid),
      .ent_p2_owner(ent_p2_owner),
      .ent_p2_owner_dirty(ent_p2_owner_dirty),
      .ent_p2_forwarded(ent_p2_forwarded),
      .ent_p2_data_home(ent_p2_data_home),
      .ent_p2_passed_dirty(ent_p2_passed_dirty),
      .ent_p2_snoop_lost(ent_p2_snoop_lost)
  );

  // CleanShareds whose owner's data took a B error in memory pass again before their Comp.
  // So do those whose wait for the B the timeout closed, because a late B error would find
  // the owner still holding the only good copy clean after the tracker has gone.
  reg [N-1:0] clean_berr;
  always @* begin
    for (i = 0; i < N; i = i + 1)
    clean_berr[i] = ((mem_trk_wr_done_valid && mem_trk_wr_done_err && (mem_trk_wr_done_trk == i[5:0])) ||
        (tmo_any && (tmo_pick == i[5:0]))) && e_wait_wr[i] && e_wr_mem[i] && (e_step[i] == STEP_COMMIT) &&
        (ent_opc_flat[i*5+:5] == VH_REQ_CLEAN_SHARED);
  end

  wire release_valid;
  wire [`VH_TRK_W-1:0] release_idx;

  vh_trk_pend u_pend (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(alloc_valid),
      .alloc_idx(alloc_idx),
      .alloc_data(alloc_wns || alloc_amo),
      .alloc_atomic(alloc_amo),
      .ent_live(e_valid),
      .send_free_req(free_cand),
      .send_leave_req(leave_cand),
      .send_amo_req(amo_cand),
      .send_timeout_req(e_tmo_pend & ~answered),
      .handoff_valid(handoff_valid),
      .handoff_idx(handoff_idx),
      .ent_src_flat(ent_src_flat),
      .ent_txnid_flat(ent_txnid_flat),
      .ent_gen_flat(ent_gen_flat),
      .ent_opc_flat(ent_opc_flat),
      .ent_size_flat(ent_size_flat),
      .ent_offset_flat(ent_offset_flat),
      .ent_amo_now(amo_now),
      .ent_read_missing(e_read_missing),
      .ent_wait_snp(e_wait_snp),
      .ent_dat_wait(e_dat_wait),
      .ent_closing(e_closing),
      .ent_wait_rd(e_wait_rd),
      .ent_rd_mem(e_rd_mem),
      .ent_rd_buf(e_rd_buf),
      .ent_wait_wr(e_wait_wr),
      .ent_wr_mem(e_wr_mem),
      .ent_wait_amo(e_wait_amo),
      .ent_blocked(blocked | e_need_pass | e_in_pipe),
      .upd_valid(upd_valid),
      .upd_idx(upd_idx),
      .upd_replay(upd_replay),
      .dec_p3_atomic(dec_p3_atomic),
      .dec_p3_comp_data(dec_p3_comp_data),
      .dec_p3_comp_data_source(dec_p3_comp_data_source),
      .dec_p3_comp_data_poison(dec_p3_comp_data_poison),
      .dec_p3_response(dec_p3_response),
      .dec_p3_response_end(dec_p3_response_end),
      .dec_p3_response_opcode(dec_p3_response_opcode),
      .dec_p3_response_state(dec_p3_response_state),
      .dec_p3_response_error(dec_p3_response_error),
      .dec_p3_arm_snoop(dec_p3_arm_snoop),
      .dec_p3_arm_write(dec_p3_arm_write),
      .dec_p3_arm_node(dec_p3_arm_node),
      .dec_p3_header_valid(dec_p3_header_valid),
      .dec_p3_header_state(dec_p3_header_state),
      .dec_p3_header_error(dec_p3_header_error),
      .snp_trk_done_valid(snp_trk_done_valid),
      .snp_trk_done_trk(snp_trk_done_trk),
      .snp_trk_done_dhome(snp_trk_done_dhome),
      .dbuf_trk_done_valid(dbuf_trk_done_valid),
      .dbuf_trk_done_trk(dbuf_trk_done_trk),
      .mem_trk_wr_done_valid(mem_trk_wr_done_valid),
      .mem_trk_wr_done_trk(mem_trk_wr_done_trk),
      .mem_trk_wr_done_err(mem_trk_wr_done_err),
      .mem_trk_rd_dirty_valid(mem_trk_rd_dirty_valid),
      .mem_trk_rd_dirty_trk(mem_trk_rd_dirty_trk),
      .amo_trk_done_valid(amo_trk_done_valid),
      .amo_trk_done_trk(amo_trk_done_trk),
      .cmp_trk_rsp_ready(cmp_trk_rsp_ready),
      .cmp_trk_dat_ready(cmp_trk_dat_ready),
      .ent_amo_pend(e_amo_pend),
      .ent_cdat_pend(e_cdat_pend),
      .ent_rsp_pend(e_rsp_pend),
      .ent_rsp_end(e_rsp_end),
      .ent_arm_req(e_arm_req),
      .ent_hdr_rewrite(e_hdr_rewrite),
      .free_valid(free_any),
      .free_idx(free_pick),
      .leave_valid(leave_valid),
      .leave_idx(leave_idx),
      .rsp_load(rsp_load),
      .rsp_pick(rsp_pick),
      .amo_valid(amo_any),
      .amo_pick(amo_pick),
      .amo_skip(amo_skip),
      .timeout_valid(tmo_any),
      .timeout_pick(tmo_pick),
      .view_idx(view_idx),
      .ent_p2_header_state(ent_p2_header_state),
      .ent_p2_header_error(ent_p2_header_error),
      .trk_arb_free_valid(release_valid),
      .trk_arb_free_idx(release_idx),
      .trk_cmp_rsp_valid(trk_cmp_rsp_valid),
      .trk_cmp_rsp_opc(trk_cmp_rsp_opc),
      .trk_cmp_rsp_tgt(trk_cmp_rsp_tgt),
      .trk_cmp_rsp_txnid(trk_cmp_rsp_txnid),
      .trk_cmp_rsp_htid(trk_cmp_rsp_htid),
      .trk_cmp_rsp_resp(trk_cmp_rsp_resp),
      .trk_cmp_rsp_err(trk_cmp_rsp_err),
      .trk_cmp_hdr_valid(trk_cmp_hdr_valid),
      .trk_cmp_hdr_trk(trk_cmp_hdr_trk),
      .trk_cmp_hdr_tgt(trk_cmp_hdr_tgt),
      .trk_cmp_hdr_txnid(trk_cmp_hdr_txnid),
      .trk_cmp_hdr_htid(trk_cmp_hdr_htid),
      .trk_cmp_hdr_resp(trk_cmp_hdr_resp),
      .trk_cmp_hdr_err(trk_cmp_hdr_err),
      .trk_cmp_dat_valid(trk_cmp_dat_valid),
      .trk_cmp_dat_trk(trk_cmp_dat_trk),
      .trk_cmp_dat_src(trk_cmp_dat_src),
      .trk_cmp_dat_poison(trk_cmp_dat_poison),
      .trk_dbuf_arm_valid(trk_dbuf_arm_valid),
      .trk_dbuf_arm_trk(trk_dbuf_arm_trk),
      .trk_dbuf_arm_gen(trk_dbuf_arm_gen),
      .trk_dbuf_arm_kind(trk_dbuf_arm_kind),
      .trk_dbuf_arm_node(trk_dbuf_arm_node),
      .trk_dbuf_clr_valid(trk_dbuf_clr_valid),
      .trk_dbuf_clr_trk(trk_dbuf_clr_trk),
      .trk_dbuf_close_valid(trk_dbuf_close_valid),
      .trk_dbuf_close_trk(trk_dbuf_close_trk),
      .trk_amo_valid(trk_amo_valid),
      .trk_amo_trk(trk_amo_trk),
      .trk_amo_opc(trk_amo_opc),
      .trk_amo_size(trk_amo_size),
      .trk_amo_offset(trk_amo_offset),
      .trk_mem_detach_valid(trk_mem_detach_valid),
      .trk_mem_detach_trk(trk_mem_detach_trk),
      .trk_snp_abort_valid(trk_snp_abort_valid),
      .trk_snp_abort_trk(trk_snp_abort_trk),
      .trk_perf_busy(trk_perf_busy)
  );

  assign ev_tmo = tmo_any;
  assign ev_tmo_idx = tmo_pick;

  // The write queue takes the free before the hold. A tracker held for a silent core has
  // finished with its line, and the restore pass of a failed write must not wait for it.
  assign trk_mem_free_valid = release_valid;
  assign trk_mem_free_idx = release_idx;

  // Return to the arbiter
  vh_trk_hold u_hold (
      .clk(clk),
      .rst_n(rst_n),
      .release_valid(release_valid),
      .release_idx(release_idx),
      .snp_trk_owed(snp_trk_owed),
      .trk_arb_free_valid(trk_arb_free_valid),
      .trk_arb_free_idx(trk_arb_free_idx)
  );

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
          if (amo_any && (amo_pick == e[5:0]) && amo_skip) begin
            e_need_pass[e] <= 1'b1;
            e_step[e] <= STEP_FINAL;
          end

          // Close whatever is outstanding
          if (tmo_any && (tmo_pick == e[5:0])) begin
            if (e_dat_wait[e] && !e_closing[e]) e_data_missing[e] <= 1'b1;
            if (e_wait_rd[e] && e_rd_mem[e]) e_read_missing[e] <= 1'b1;
          end

          if (leave_valid && (leave_idx == e[5:0])) e_released[e] <= 1'b1;
          if (free_any && (free_pick == e[5:0])) begin
            e_valid[e] <= 1'b0;
            e_gen[e]   <= e_gen[e] + 1'b1;
          end
        end
      end
    end
  end

  vh_trk_pin #(
      .SET_W(SET_W)
  ) u_pin (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(alloc_valid),
      .alloc_idx(alloc_idx),
      .free_valid(free_any),
      .free_idx(free_pick),
      .update_valid(upd_valid && !upd_replay),
      .update_idx(upd_idx),
      .update_pin_sf(dec_p3_pin_sf),
      .update_pin_llt(dec_p3_pin_llt),
      .sf_p3_way(sf_p3_way),
      .llt_p3_way(llt_p3_way),
      .ent_live(e_valid),
      .ent_sla_flat(ent_sla_flat),
      .p1_valid(p1_valid),
      .p1_set(p1_set),
      .dir_p2_pin_sf(dir_p2_pin_sf),
      .dir_p2_pin_llt(dir_p2_pin_llt)
  );

  // View for the op in P2
  assign ent_p2_generation = e_gen[view_idx];
  assign ent_p2_step = e_step[view_idx];
  assign ent_p2_data_invalid = e_data_invalid[view_idx];
  assign ent_p2_data_missing = e_data_missing[view_idx];
  assign ent_p2_read_buffer = e_rd_buf[view_idx];
  assign ent_p2_atomic_wrote = e_amo_wrote[view_idx];

endmodule
