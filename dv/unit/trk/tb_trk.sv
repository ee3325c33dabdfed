// Tracker unit testbench with behavioral SF, LLC, snoop, data, memory and completion units
module tb_trk;

  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  `include "vh_flit.vh"
  `include "vh_func.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SET_W = 2;
  localparam SETS = 1 << SET_W;
  // Only two ways per set are used, so victims and pins matter
  localparam WAYS = 2;
  localparam LINES = 12;
  localparam N = 64;
  localparam TICK_DIV = 64;
  localparam TIMEOUT = 3;
  localparam [4:0] SLICE = 5'd9;

  bit clk = 0;
  bit rst_n = 0;
  always #5 clk = ~clk;

  int unsigned seed;
  int unsigned cycle = 0;
  int errors = 0;

  function automatic void fail(input string msg);
    errors++;
    $display("ERROR @%0d: %s", cycle, msg);
  endfunction

  // DUT inputs
  logic             arb_trk_alloc_valid = 0;
  logic [      5:0] arb_trk_alloc_idx = 0;
  logic [     80:0] arb_trk_alloc_flit = 0;
  logic             ing_rsp_valid = 0;
  logic [     45:0] ing_rsp_flit = 0;
  logic [     39:0] fence_nodes = 0;
  logic [      5:0] snp_owner_ev_trk = 0;
  wire  [     41:0] trk_owner_ev_line;
  logic             sf_p3_hit;
  logic [      3:0] sf_p3_way;
  logic [      1:0] sf_p3_state;
  logic [      4:0] sf_p3_owner;
  logic [     31:0] sf_p3_sharers;
  logic             sf_p3_unconfirmed;
  logic             sf_p3_alloc_ok;
  logic             sf_p3_victim_valid;
  logic             sf_p3_bi_hit;
  logic             sf_p3_bi_full;
  logic             sf_p3_replay;
  logic             llt_p3_hit;
  logic [      3:0] llt_p3_way;
  logic             llt_p3_dirty;
  logic             llt_p3_alloc_ok;
  logic             llt_p3_victim_valid;
  logic             llt_p3_victim_dirty;
  logic [     36:0] llt_p3_victim_sla;
  logic             llt_p3_replay;
  logic             excl_p3_ok;
  logic             mem_p3_wq_full;
  logic             mem_p3_wq_match;
  logic             lld_p3_busy;
  logic             snp_trk_done_valid = 0;
  logic [      5:0] snp_trk_done_trk = 0;
  logic [     31:0] snp_trk_done_keep_vec = 0;
  logic             snp_trk_done_owner_valid = 0;
  logic [      4:0] snp_trk_done_owner = 0;
  logic             snp_trk_done_owner_dirty = 0;
  logic             snp_trk_done_fwd = 0;
  logic             snp_trk_done_dhome = 0;
  logic             snp_trk_done_pdirty = 0;
  logic [     31:0] snp_trk_done_unanswered = 0;
  logic             snp_trk_done_lost = 0;
  logic [     63:0] snp_trk_owed = 0;
  logic [     63:0] snp_trk_unsent = 0;
  logic             ing_dat_hint_valid = 0;
  logic [      5:0] ing_dat_hint_trk = 0;
  logic [     63:0] dbuf_trk_owed = 0;
  logic             dbuf_trk_done_valid = 0;
  logic [      5:0] dbuf_trk_done_trk = 0;
  logic             dbuf_trk_done_inval = 0;
  logic             dbuf_trk_done_pdirty = 0;
  logic             dbuf_trk_done_poison = 0;
  logic             mem_trk_rd_done_poison = 0;
  logic             mem_trk_wr_done_err = 0;
  logic             amo_trk_done_poison = 0;
  logic             amo_trk_done_wrote = 1;
  logic             lld_trk_rd_done_valid = 0;
  logic [      5:0] lld_trk_rd_done_trk = 0;
  logic             lld_trk_rd_done_refetch = 0;
  logic             lld_wr_done_valid = 0;
  logic [      6:0] lld_wr_done_buf = 0;
  logic             mem_trk_rd_done_valid = 0;
  logic [      5:0] mem_trk_rd_done_trk = 0;
  logic             mem_trk_wr_done_valid = 0;
  logic [      5:0] mem_trk_wr_done_trk = 0;
  logic             mem_trk_rd_dirty_valid = 0;
  logic [      5:0] mem_trk_rd_dirty_trk = 0;
  logic             amo_trk_done_valid = 0;
  logic [      5:0] amo_trk_done_trk = 0;
  logic             cmp_trk_sent_valid = 0;
  logic [      5:0] cmp_trk_sent_trk = 0;
  logic             cmp_trk_rsp_sent_valid = 0;
  logic [      5:0] cmp_trk_rsp_sent_trk = 0;
  logic             mem_trk_rd_taken_valid = 0;
  logic [      5:0] mem_trk_rd_taken_trk = 0;
  logic             cmp_trk_rsp_ready = 0;
  logic             cmp_trk_dat_ready = 0;
  logic             sf_p0_req_valid = 0;
  logic [      2:0] sf_p0_req_kind = VH_OPK_BIA;
  logic [      2:0] sf_p0_req_bi = 0;
  logic [     36:0] sf_p0_req_sla = 0;
  logic             sf_bi_freed = 0;
  logic             ras_p0_req_valid = 0;
  logic [SET_W-1:0] ras_p0_req_set = 0;
  logic             mem_p0_req_valid = 0;
  logic [      4:0] mem_p0_req_slot = 0;
  logic [     36:0] mem_p0_req_sla = 0;
  logic [     31:0] snp_wbpend_nz = 0;

  // DUT outputs
  wire              trk_arb_free_valid;
  wire  [      5:0] trk_arb_free_idx;
  wire              trk_mem_free_valid;
  wire  [      5:0] trk_mem_free_idx;
  wire              trk_sf_p0_gnt;
  wire              trk_ras_p0_gnt;
  wire              trk_mem_p0_gnt;
  wire              dir_init_done;
  wire              trk_tick;
  wire              dir_p1_valid;
  wire  [      2:0] dir_p1_kind;
  wire  [     36:0] dir_p1_sla;
  wire  [      6:0] dir_p1_src;
  wire  [SET_W-1:0] dir_p1_set_sf_tag_a;
  wire  [SET_W-1:0] dir_p1_set_sf_tag_b;
  wire  [SET_W-1:0] dir_p1_set_sf_state;
  wire  [SET_W-1:0] dir_p1_set_sf_fwd;
  wire  [SET_W-1:0] dir_p1_set_llt;
  wire  [SET_W-1:0] dir_p1_set_excl;
  wire  [     15:0] dir_p2_pin_sf;
  wire  [     15:0] dir_p2_pin_llt;
  wire              dir_p4_valid;
  wire  [      2:0] dir_p4_kind;
  wire  [     36:0] dir_p4_sla;
  wire  [      2:0] dir_p4_bi;
  wire  [      1:0] dir_p4_sf_op;
  wire  [      1:0] dir_p4_sf_state;
  wire  [      4:0] dir_p4_sf_owner;
  wire  [     31:0] dir_p4_sf_sharers;
  wire              dir_p4_sf_unconfirmed;
  wire  [      1:0] dir_p4_llt_op;
  wire              dir_p4_llt_dirty;
  wire              dir_p4_snp_valid;
  wire  [      8:0] dir_p4_snp_htid;
  wire  [      3:0] dir_p4_snp_opc;
  wire  [     41:0] dir_p4_snp_line;
  wire  [     31:0] dir_p4_snp_vec;
  wire  [      6:0] dir_p4_snp_fwd_node;
  wire  [      7:0] dir_p4_snp_fwd_txnid;
  wire              dir_p4_snp_owner_valid;
  wire  [      4:0] dir_p4_snp_owner;
  wire              dir_p4_lld_rd_valid;
  wire  [SET_W-1:0] dir_p4_lld_rd_set;
  wire  [      3:0] dir_p4_lld_rd_way;
  wire  [      5:0] dir_p4_lld_rd_trk;
  wire  [      1:0] dir_p4_lld_rd_dst;
  wire              dir_p4_lld_rd_dirty;
  wire              dir_p4_lld_wr_valid;
  wire  [SET_W-1:0] dir_p4_lld_wr_set;
  wire  [      3:0] dir_p4_lld_wr_way;
  wire  [      6:0] dir_p4_lld_wr_buf;
  wire              dir_p4_lld_wr_wq;
  wire              dir_p4_poison_valid;
  wire  [      5:0] dir_p4_poison_trk;
  wire              dir_p4_wq_valid;
  wire  [     41:0] dir_p4_wq_line;
  wire              dir_p4_wq_src_llc;
  wire  [SET_W-1:0] dir_p4_wq_set;
  wire  [      3:0] dir_p4_wq_way;
  wire  [      6:0] dir_p4_wq_buf;
  wire              dir_p4_wq_notify;
  wire  [      5:0] dir_p4_wq_trk;
  wire              dir_p4_mem_rd_valid;
  wire  [     41:0] dir_p4_mem_rd_line;
  wire  [      5:0] dir_p4_mem_rd_trk;
  wire  [      1:0] dir_p4_mem_rd_dst;
  wire              dir_p4_restore_drop_valid;
  wire  [      4:0] dir_p4_restore_drop_slot;
  wire              dir_p4_excl_set_valid;
  wire  [      5:0] dir_p4_excl_set_rq;
  wire              dir_p4_excl_clr_valid;
  wire              dir_p4_wbpend_dec_valid;
  wire  [      4:0] dir_p4_wbpend_dec_node;
  wire              trk_cmp_rsp_valid;
  wire  [      3:0] trk_cmp_rsp_opc;
  wire  [      6:0] trk_cmp_rsp_tgt;
  wire  [      7:0] trk_cmp_rsp_txnid;
  wire  [      5:0] trk_cmp_rsp_trk;
  wire  [      8:0] trk_cmp_rsp_htid;
  wire  [      2:0] trk_cmp_rsp_resp;
  wire  [      1:0] trk_cmp_rsp_err;
  wire              trk_cmp_hdr_valid;
  wire  [      5:0] trk_cmp_hdr_trk;
  wire  [      6:0] trk_cmp_hdr_tgt;
  wire  [      7:0] trk_cmp_hdr_txnid;
  wire  [      8:0] trk_cmp_hdr_htid;
  wire  [      2:0] trk_cmp_hdr_resp;
  wire  [      1:0] trk_cmp_hdr_err;
  wire              trk_cmp_dat_valid;
  wire  [      5:0] trk_cmp_dat_trk;
  wire              trk_cmp_dat_src;
  wire              trk_cmp_dat_poison;
  wire              trk_dbuf_arm_valid;
  wire  [      5:0] trk_dbuf_arm_trk;
  wire  [      1:0] trk_dbuf_arm_gen;
  wire  [      1:0] trk_dbuf_arm_kind;
  wire  [      6:0] trk_dbuf_arm_node;
  wire              trk_dbuf_clr_valid;
  wire  [      5:0] trk_dbuf_clr_trk;
  wire              trk_dbuf_close_valid;
  wire  [      5:0] trk_dbuf_close_trk;
  wire              trk_dbuf_tmo_valid;
  wire  [      5:0] trk_dbuf_tmo_trk;
  wire              trk_amo_valid;
  wire  [      5:0] trk_amo_trk;
  wire  [      4:0] trk_amo_opc;
  wire  [      2:0] trk_amo_size;
  wire  [      5:0] trk_amo_offset;
  wire              trk_mem_detach_valid;
  wire  [      5:0] trk_mem_detach_trk;
  wire              trk_snp_abort_valid;
  wire  [      5:0] trk_snp_abort_trk;
  wire              trk_ev_valid;
  wire  [      4:0] trk_ev_class;
  wire  [     47:0] trk_ev_addr;
  wire  [      6:0] trk_ev_node;
  wire  [     15:0] trk_ev_info;
  wire  [     31:0] trk_ev_cnt;
  wire              trk_perf_llc_hit;
  wire              trk_perf_llc_miss;
  wire  [      6:0] trk_perf_busy;

  vh_trk #(
      .SET_W(SET_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .strap_slice_idx(SLICE),
      .cfg_tick_div(16'(TICK_DIV)),
      .cfg_timeout(4'(TIMEOUT)),
      .*
  );

  // Timeout count
  // A timer of its own takes the restart events one at a time, so each can be timed alone
  localparam EV_SNOOP = 0, EV_DATA = 1, EV_MEM_READ = 2, EV_MEM_WRITE = 3, EV_SENT = 4,
      EV_MEM_TAKEN = 5, EV_ACK = 6, EV_IDLE = 7, EV_NUM = 8;

  logic [15:0] count_tick_div = 16'd1;
  logic [3:0] count_limit = 4'd1;
  logic count_alloc = 0;
  logic [5:0] count_entry = 0;
  logic [63:0] count_live = 0;
  logic [63:0] count_outside = 0;
  logic [5:0] count_answer = 0;
  logic [5:0] count_answer_idx = 0;
  logic [63:0] count_ack = 0;
  logic [63:0] count_hint = 0;
  logic count_grant = 1;
  wire count_tick;
  wire [63:0] count_answered;
  wire [63:0] count_pending;
  wire count_fire = count_grant && count_pending[count_entry] && !count_answered[count_entry];

  vh_trk_timer u_count (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_tick_div(count_tick_div),
      .cfg_timeout(count_limit),
      .alloc_valid(count_alloc),
      .alloc_idx(count_entry),
      .ent_live(count_live),
      .ent_outside(count_outside),
      .snp_trk_done_valid(count_answer[EV_SNOOP]),
      .snp_trk_done_trk(count_answer_idx),
      .dbuf_trk_done_valid(count_answer[EV_DATA]),
      .dbuf_trk_done_trk(count_answer_idx),
      .mem_trk_rd_done_valid(count_answer[EV_MEM_READ]),
      .mem_trk_rd_done_trk(count_answer_idx),
      .mem_trk_rd_taken_valid(count_answer[EV_MEM_TAKEN]),
      .mem_trk_rd_taken_trk(count_answer_idx),
      .mem_trk_wr_done_valid(count_answer[EV_MEM_WRITE]),
      .mem_trk_wr_done_trk(count_answer_idx),
      .cmp_trk_sent_valid(count_answer[EV_SENT]),
      .cmp_trk_sent_trk(count_answer_idx),
      .ack_hit(count_ack),
      .ent_hint(count_hint),
      .timeout_valid(count_fire),
      .timeout_pick(count_entry),
      .trk_tick(count_tick),
      .ent_answered(count_answered),
      .ent_timeout_pending(count_pending),
      .trk_dbuf_tmo_valid(),
      .trk_dbuf_tmo_trk()
  );

  // Home ID of the tracker's completions, on a send stage of its own. An error completion
  // carries htid 0, every other one the tracker's htid.
  logic [63:0] send_rsp_req = 0;
  logic send_alloc = 0;
  logic [5:0] send_alloc_idx = 0;
  logic send_update = 0;
  logic [5:0] send_update_idx = 0;
  logic send_fenced = 0;
  logic send_response = 0;
  logic send_header = 0;
  wire send_rsp_valid;
  wire [5:0] send_rsp_trk;
  wire [8:0] send_rsp_htid;
  wire send_hdr_valid;
  wire [5:0] send_hdr_trk;
  wire [8:0] send_hdr_htid;
  int send_checks = 0;

  vh_trk_send u_send_htid (
      .clk(clk),
      .rst_n(rst_n),
      .send_free_req(64'd0),
      .send_leave_req(64'd0),
      .send_rsp_req(send_rsp_req),
      .send_dat_req(64'd0),
      .send_amo_req(64'd0),
      .send_arm_req(64'd0),
      .send_rewrite_req(64'd0),
      .send_timeout_req(64'd0),
      .send_close_req(64'd0),
      .handoff_valid(1'b0),
      .handoff_idx(6'd0),
      .ent_src_flat({64{7'd3}}),
      .ent_txnid_flat('0),
      .ent_gen_flat({64{2'd1}}),
      .ent_opc_flat('0),
      .ent_size_flat('0),
      .ent_offset_flat('0),
      .ent_rsp_opc_flat({64{VH_RSP_COMP}}),
      .ent_rsp_resp_flat('0),
      .ent_rsp_err_flat({64{VH_ERR_DERR}}),
      .ent_hdr_resp_flat('0),
      .ent_hdr_err_flat('0),
      .ent_arm_kind_flat('0),
      .ent_cdat_src(64'd0),
      .ent_cdat_poison(64'd0),
      .ent_amo_now(64'd0),
      .ent_read_missing(64'd0),
      .ent_memory_read(64'd0),
      .ent_wait_snoop(64'd0),
      .ent_live({64{1'b1}}),
      .alloc_valid(send_alloc),
      .alloc_idx(send_alloc_idx),
      .update_valid(send_update),
      .update_replay(1'b0),
      .update_idx(send_update_idx),
      .decision_arm_snoop(1'b0),
      .decision_arm_write(1'b0),
      .decision_arm_node(7'd0),
      .decision_fenced(send_fenced),
      .decision_response(send_response),
      .decision_header_valid(send_header),
      .decision_header_resp(VH_ST_I),
      .decision_header_err(VH_ERR_DERR),
      .cmp_trk_rsp_ready(1'b1),
      .cmp_trk_dat_ready(1'b1),
      .trk_cmp_rsp_valid(send_rsp_valid),
      .trk_cmp_rsp_trk(send_rsp_trk),
      .trk_cmp_rsp_htid(send_rsp_htid),
      .trk_cmp_hdr_valid(send_hdr_valid),
      .trk_cmp_hdr_trk(send_hdr_trk),
      .trk_cmp_hdr_htid(send_hdr_htid)
  );

  // From a falling edge: a pass of the entry, fenced or not, that may decide a Comp and a
  // CompData header, then the Comp that the entry has pending
  task automatic send_htid_case(input int entry, input bit realloc, input bit fenced,
                                input bit response, input bit header, input bit [8:0] want_hdr,
                                input bit [8:0] want_rsp);
    if (realloc) begin
      send_alloc = 1;
      send_alloc_idx = 6'(entry);
      @(negedge clk);
      send_alloc = 0;
    end
    send_update = 1;
    send_update_idx = 6'(entry);
    send_fenced = fenced;
    send_response = response;
    send_header = header;
    @(negedge clk);
    send_update   = 0;
    send_fenced   = 0;
    send_response = 0;
    send_header   = 0;
    if (header && !(send_hdr_valid && send_hdr_trk == 6'(entry) && send_hdr_htid == want_hdr))
      fail($sformatf(
           "header of tracker %0d (fenced %0d) with htid %h, expected %h",
           entry,
           fenced,
           send_hdr_htid,
           want_hdr
           ));
    send_rsp_req[entry] = 1;
    @(negedge clk);
    send_rsp_req[entry] = 0;
    if (!(send_rsp_valid && send_rsp_trk == 6'(entry) && send_rsp_htid == want_rsp))
      fail($sformatf(
           "Comp of tracker %0d (fenced %0d, decided %0d) with htid %h, expected %h",
           entry,
           fenced,
           response,
           send_rsp_htid,
           want_rsp
           ));
    @(negedge clk);
    send_checks++;
  endtask

  int count_trials = 0;

  function automatic string event_name(input int kind);
    case (kind)
      EV_SNOOP: return "snoop job complete";
      EV_DATA: return "data complete";
      EV_MEM_READ: return "memory read complete";
      EV_MEM_WRITE: return "memory write complete";
      EV_SENT: return "CompData sent";
      EV_MEM_TAKEN: return "streamed read taken";
      EV_ACK: return "CompAck";
      default: return "waiting on nothing outside";
    endcase
  endfunction

  function automatic int count_div();
    return (count_tick_div == 16'd0) ? 1 : int'(count_tick_div);
  endfunction

  function automatic int count_lim();
    return (count_limit == 4'd0) ? 1 : int'(count_limit);
  endfunction

  // Drive one event for an entry during the current cycle, from a falling edge. The timer
  // takes it at the next rising edge, and its count reads zero from the cycle after. Waiting
  // on nothing outside is one cycle with the entry's outside wait dropped.
  task automatic count_event(input int kind, input int entry);
    if (kind == EV_ACK) count_ack[entry] = 1'b1;
    else if (kind == EV_IDLE) count_outside[entry] = 1'b0;
    else begin
      count_answer[kind] = 1'b1;
      count_answer_idx   = 6'(entry);
    end
    @(negedge clk);
    count_answer = '0;
    count_ack = '0;
    count_outside[entry] = 1'b1;
  endtask

  // Waits until the entry's timeout fires and returns the cycle, or -1 after the limit
  task automatic count_wait_fire(input int entry, input int unsigned limit, output int fired);
    fired = -1;
    while (cycle <= limit && fired < 0) begin
      if (count_fire) fired = int'(cycle);
      @(negedge clk);
    end
  endtask

  // Waits a number of cycles and keeps the first one in which the entry's timeout fired
  task automatic count_watch(input int cycles, inout int fired);
    for (int i = 0; i < cycles; i++) begin
      if (count_fire && fired < 0) fired = int'(cycle);
      @(negedge clk);
    end
  endtask

  // One trial from a falling edge: a fresh entry waits outside, the event comes at the end of
  // the window that the wait's own start leaves, and the timeout is timed from the event. With
  // again set, the same event comes once more in the last cycle before the earliest timeout, so
  // the first window must pass without one. Another entry gets the same event in that cycle
  // otherwise, which must not restart this one.
  task automatic count_trial(input int kind, input int entry, input int phase, input bit again,
                             output int took);
    int gap = (count_lim() - 1) * count_div();
    int window = count_lim() * count_div();
    int other = entry ^ 1;
    int unsigned restart;
    int early = -1;
    int fired;
    took = -1;

    // Fresh entry and a decoy, both held at zero while they wait on nothing outside
    count_entry = 6'(entry);
    count_alloc = 1'b1;
    count_live[entry] = 1'b1;
    count_live[other] = 1'b1;
    count_outside[entry] = 1'b0;
    count_outside[other] = 1'b0;
    @(negedge clk);
    count_alloc = 1'b0;

    // Prescaler phase
    while (!count_tick) @(negedge clk);
    repeat (phase) @(negedge clk);

    // The outside wait starts, and the count with it
    restart = cycle;
    count_outside[entry] = 1'b1;
    count_outside[other] = 1'b1;
    if (kind != EV_IDLE) begin
      count_watch(gap - 1, early);
      count_event(kind, entry);
      restart = cycle;
    end

    // A second answer in time, or the decoy
    if (gap > 0) begin
      count_watch(gap - 1, early);
      if (again) begin
        count_event(kind, entry);
        restart = cycle;
      end else count_event(kind, other);
    end

    if (early >= 0)
      fail($sformatf(
           "timeout in cycle %0d, before %s in cycle %0d", early, event_name(kind), restart));
    count_wait_fire(entry, restart + window + 2, fired);
    if (fired < 0)
      fail($sformatf(
           "no timeout %0d cycles after %s (limit %0d, tick_div %0d)",
           window + 2,
           event_name(
               kind
           ),
           count_lim(),
           count_div()
           ));
    else took = fired - int'(restart);

    count_live[entry] = 1'b0;
    count_live[other] = 1'b0;
    count_outside[entry] = 1'b0;
    count_outside[other] = 1'b0;
    @(negedge clk);
  endtask

  // An answer that comes while the timeout waits for its turn cancels it
  task automatic count_cancel(input int kind, input int entry);
    int gap = (count_lim() - 1) * count_div();
    int unsigned restart;
    int fired;
    count_due(entry, "no waiting timeout to cancel");
    count_event(kind, entry);
    restart = cycle;
    count_grant = 1'b1;
    if (count_pending[entry]) fail($sformatf("waiting timeout kept after %s", event_name(kind)));
    count_wait_fire(entry, restart + gap, fired);
    if (fired >= 0)
      fail($sformatf(
           "timeout %0d cycles after %s cancelled it", fired - int'(restart), event_name(kind)));
    count_live[entry] = 1'b0;
    count_outside[entry] = 1'b0;
    @(negedge clk);
  endtask

  // Makes the entry's timeout due while it may not be sent
  task automatic count_due(input int entry, input string missing = "hold: no waiting timeout");
    count_entry = 6'(entry);
    count_alloc = 1'b1;
    count_live[entry] = 1'b1;
    count_outside[entry] = 1'b1;
    count_grant = 1'b0;
    @(negedge clk);
    count_alloc = 1'b0;
    repeat (count_lim() * count_div() + 4) @(negedge clk);
    if (!count_pending[entry]) fail(missing);
  endtask

  // A SnpResp or data flit holds a due timeout in its own cycle and the 8 after it, and the
  // report that follows cancels it. Flits in every cycle hold a due timeout off for at most
  // 16 cycles.
  task automatic count_hold(input int entry);
    int unsigned start;
    int fired;

    // One flit
    count_due(entry);
    count_hint[entry] = 1'b1;
    count_grant = 1'b1;
    start = cycle;
    @(negedge clk);
    count_hint[entry] = 1'b0;
    count_wait_fire(entry, start + 20, fired);
    if (fired != int'(start) + 9)
      fail($sformatf("hold: timeout %0d cycles after the flit, expected 9", fired - int'(start)));
    @(negedge clk);

    // A flit and its report two cycles later, which restarts the count
    if (count_lim() >= 2) begin
      count_due(entry);
      count_hint[entry] = 1'b1;
      count_grant = 1'b1;
      @(negedge clk);
      count_hint[entry] = 1'b0;
      @(negedge clk);
      count_event(EV_DATA, entry);
      start = cycle;
      count_wait_fire(entry, start + (count_lim() - 1) * count_div(), fired);
      if (fired >= 0)
        fail($sformatf(
             "hold: timeout %0d cycles after the report that followed its flit", fired - int'(start)
             ));
      count_live[entry] = 1'b0;
      count_outside[entry] = 1'b0;
      @(negedge clk);
    end

    // Strays in every cycle
    count_due(entry);
    count_hint[entry] = 1'b1;
    count_grant = 1'b1;
    start = cycle;
    count_wait_fire(entry, start + 20, fired);
    count_hint[entry] = 1'b0;
    if (fired < 0 || fired > int'(start) + 16)
      fail($sformatf("hold: strays held the timeout off until %0d cycles", fired - int'(start)));
    count_live[entry] = 1'b0;
    count_outside[entry] = 1'b0;
    @(negedge clk);
  endtask

  // Every event at every prescaler phase, timed against the window of the specification, with
  // both ends of the window reached
  task automatic count_check(input int tick_div, input int limit);
    int entry = 0;
    count_tick_div = 16'(tick_div);
    count_limit = 4'(limit);
    repeat (2 * count_div() + 2) @(negedge clk);
    for (int kind = 0; kind < EV_NUM; kind++) begin
      for (int again = 0; again < 2; again++) begin
        int low = 1 << 30;
        int high = -1;
        int lower = (count_lim() - 1) * count_div() + 1;
        int upper = count_lim() * count_div();
        if (again && count_lim() < 2) continue;
        for (int phase = 0; phase < count_div(); phase++) begin
          int took;
          count_trial(kind, entry, phase, again[0], took);
          count_trials++;
          entry = (entry + 7) % N;
          if (took < 0) continue;
          if (took < lower || took > upper)
            fail($sformatf(
                 "timeout %0d cycles after %s%s, window %0d to %0d (limit %0d, tick_div %0d)",
                 took,
                 event_name(
                     kind
                 ),
                 again ? " answered in time" : "",
                 lower,
                 upper,
                 limit,
                 tick_div
                 ));
          if (took < low) low = took;
          if (took > high) high = took;
        end
        if (low != lower || high != upper)
          fail($sformatf(
               "timeouts after %s%s took %0d to %0d cycles over all phases, window %0d to %0d",
               event_name(
                   kind
               ),
               again ? " answered in time" : "",
               low,
               high,
               lower,
               upper
               ));
      end
      if (count_lim() >= 2 && kind != EV_IDLE) count_cancel(kind, (kind * 9) % N);
    end
    count_hold(5);
  endtask

  // Behavioral SF and LLC tag arrays
  bit        sf_v   [SETS][WAYS];
  bit [36:0] sf_tag [SETS][WAYS];
  bit [ 1:0] sf_st  [SETS][WAYS];
  bit [ 4:0] sf_own [SETS][WAYS];
  bit [31:0] sf_sh  [SETS][WAYS];
  bit        sf_unc [SETS][WAYS];
  bit        llc_v  [SETS][WAYS];
  bit [36:0] llc_tag[SETS][WAYS];
  bit        llc_d  [SETS][WAYS];

  // Lookup pipeline mirror; replays are drawn when the op enters P1
  typedef struct {
    bit        valid;
    bit [2:0]  kind;
    bit [36:0] sla;
    bit [5:0]  idx;
    bit        sf_replay;
    bit        llt_replay;
    bit        bi_hit;
    bit        wq_full;
    bit        wq_match;
    bit        lld_busy;
    bit        excl_ok;
  } op_t;
  op_t p2_op, p3_op, p4_op;
  bit [15:0] pin_sf_p3, pin_llt_p3;

  // P3 lookup results, also kept for the P4 write
  typedef struct {
    bit        sf_hit;
    int        sf_way;
    bit        sf_ok;
    bit        sf_vict;
    bit        llc_hit;
    int        llc_way;
    bit        llc_ok;
    bit        llc_vict;
    bit        llc_vict_d;
    bit [36:0] llc_vict_sla;
  } look_t;
  look_t p3_look, p4_look;
  bit [1:0] p4_sst;
  bit [4:0] p4_sown;
  bit [31:0] p4_ssh;
  bit p4_sunc;
  bit p4_ld;
  bit p4_wq_match;

  function automatic look_t lookup(input bit [36:0] sla, input bit [15:0] psf,
                                   input bit [15:0] pllt);
    look_t l;
    int s = int'(sla[SET_W-1:0]);
    l = '{default: 0};
    l.sf_way = -1;
    l.llc_way = -1;
    for (int w = 0; w < WAYS; w++) begin
      if (sf_v[s][w] && sf_tag[s][w] == sla) begin
        l.sf_hit = 1;
        l.sf_way = w;
      end
      if (llc_v[s][w] && llc_tag[s][w] == sla) begin
        l.llc_hit = 1;
        l.llc_way = w;
      end
    end
    if (!l.sf_hit) begin
      for (int w = WAYS - 1; w >= 0; w--) if (!psf[w] && sf_v[s][w]) l.sf_way = w;
      for (int w = WAYS - 1; w >= 0; w--) if (!psf[w] && !sf_v[s][w]) l.sf_way = w;
      l.sf_ok   = (l.sf_way >= 0);
      l.sf_vict = l.sf_ok && sf_v[s][l.sf_way];
    end else l.sf_ok = 1;
    if (!l.llc_hit) begin
      for (int w = WAYS - 1; w >= 0; w--) if (!pllt[w] && llc_v[s][w]) l.llc_way = w;
      for (int w = WAYS - 1; w >= 0; w--) if (!pllt[w] && !llc_v[s][w]) l.llc_way = w;
      l.llc_ok   = (l.llc_way >= 0);
      l.llc_vict = l.llc_ok && llc_v[s][l.llc_way];
      if (l.llc_vict) begin
        l.llc_vict_d   = llc_d[s][l.llc_way];
        l.llc_vict_sla = llc_tag[s][l.llc_way];
      end
    end else l.llc_ok = 1;
    return l;
  endfunction

  always_comb begin
    int s;
    p3_look = lookup(p3_op.sla, pin_sf_p3, pin_llt_p3);
    s = int'(p3_op.sla[SET_W-1:0]);
    sf_p3_hit = p3_look.sf_hit;
    sf_p3_way = (p3_look.sf_way >= 0) ? 4'(p3_look.sf_way) : 4'd15;
    sf_p3_state = p3_look.sf_hit ? sf_st[s][p3_look.sf_way] : VH_SF_I;
    sf_p3_owner = p3_look.sf_hit ? sf_own[s][p3_look.sf_way] : 5'd0;
    sf_p3_sharers = p3_look.sf_hit ? sf_sh[s][p3_look.sf_way] : 32'd0;
    sf_p3_unconfirmed = p3_look.sf_hit ? sf_unc[s][p3_look.sf_way] : 1'b0;
    sf_p3_alloc_ok = p3_look.sf_ok;
    sf_p3_victim_valid = p3_look.sf_vict;
    sf_p3_bi_hit = p3_op.bi_hit;
    sf_p3_bi_full = 1'b0;
    sf_p3_replay = p3_op.sf_replay;
    llt_p3_hit = p3_look.llc_hit;
    llt_p3_way = (p3_look.llc_way >= 0) ? 4'(p3_look.llc_way) : 4'd15;
    llt_p3_dirty = p3_look.llc_hit ? llc_d[s][p3_look.llc_way] : 1'b0;
    llt_p3_alloc_ok = p3_look.llc_ok;
    llt_p3_victim_valid = p3_look.llc_vict;
    llt_p3_victim_dirty = p3_look.llc_vict_d;
    llt_p3_victim_sla = p3_look.llc_vict_sla;
    llt_p3_replay = p3_op.llt_replay;
    excl_p3_ok = p3_op.excl_ok;
    mem_p3_wq_full = p3_op.wq_full;
    mem_p3_wq_match = p3_op.wq_match;
    lld_p3_busy = p3_op.lld_busy;
  end

  // Tracker model
  bit        t_busy     [N];
  bit [ 1:0] t_gen      [N];
  bit [ 4:0] t_opc      [N];
  bit [ 6:0] t_src      [N];
  bit [36:0] t_sla      [N];
  bit        t_ack_req  [N];
  bit        t_ack_sent [N];
  bit        t_ack_got  [N];
  bit        t_loss     [N];
  bit        t_tmo      [N];
  int        t_rsp      [N];
  int        t_cdat     [N];
  bit        t_psf_v    [N];
  bit [ 3:0] t_psf_w    [N];
  bit        t_pllt_v   [N];
  bit [ 3:0] t_pllt_w   [N];
  bit [ 2:0] t_hdr      [N];
  bit        t_rd_dirty [N];
  bit        t_inval    [N];
  bit        t_wrloss   [N];
  int        t_npass    [N];
  bit        t_overtaken[N];
  bit        t_done     [N];
  bit        t_snooped  [N];
  bit [31:0] t_snp_tgt  [N];
  bit        t_a_fwd    [N];
  bit        t_a_dhome  [N];
  bit        t_a_own_v  [N];
  bit [31:0] t_a_keep   [N];
  int        line_q     [bit [36:0]][$];
  int        free_pool  [$];

  // Scheduled answers
  typedef struct {
    int unsigned due;
    int          kind;
    int          idx;
    bit [31:0]   vec;
    bit          flag;
    bit          flag2;
  } ev_t;
  ev_t sched[$];
  localparam K_SNP = 0, K_DBUF = 1, K_LRD = 2, K_LWR = 3, K_MRD = 4, K_MWR = 5, K_AMO = 6,
      K_SENT = 7, K_ACK = 8, K_RDD = 9, K_RSENT = 10, K_LATE = 11, K_NUM = 12;

  // RSP flits leave the completion stand-in in the order it took them
  int unsigned rsp_sent_due = 0;

  function automatic void add(input int unsigned delay, input int kind, input int idx,
                              input bit [31:0] vec = 0, input bit flag = 0, input bit flag2 = 0);
    ev_t e;
    e.due   = cycle + delay;
    e.kind  = kind;
    e.idx   = idx;
    e.vec   = vec;
    e.flag  = flag;
    e.flag2 = flag2;
    sched.push_back(e);
  endfunction

  function automatic bit chance(input int pct);
    return ($urandom % 100) < pct;
  endfunction

  // Pending snoop answers kept for an abort; armed SnpData per tracker
  bit        snp_lost       [N];
  bit        snp_aborted    [N];
  bit [31:0] snp_vec        [N];
  bit        dat_armed      [N];
  bit [ 1:0] dat_kind       [N];
  bit        wr_arm_due     [N];
  bit        snp_dat_lost   [N];
  // The snoop engine answered for a fenced owner, so the data is closed at the report
  bit        t_fenced       [N];
  bit        closed         [N];
  int        wb_arm_now;
  bit        last_alloc;
  bit [ 5:0] last_alloc_idx;
  localparam [1:0] ARM_NONE = 2'd0, ARM_WR_LINE = 2'd1, ARM_WR_OPND = 2'd2, ARM_SNP_LINE = 2'd3;

  // SnpData can come home for every snoop but SnpMakeInvalid, except that an atomic without an
  // owner only invalidates clean copies
  function automatic bit data_may_come(input int t, input bit [3:0] snp_opc);
    bit owner = p4_look.sf_hit && (p4_sst == VH_SF_U || p4_sst == VH_SF_O);
    if (snp_opc == VH_SNP_MAKE_INVALID) return 0;
    if (t_opc[t] >= VH_REQ_ATOM_ADD && !owner) return 0;
    return 1;
  endfunction

  // Cores that owe a late SnpResp, by tracker and generation. A silent core answers after
  // late_min to late_max cycles.
  bit [31:0] owes[N][4];
  int late_min = 1;
  int late_max = 600;
  int n_late = 0;
  int unsigned late_at[N];
  int unsigned reuse_back_at = 0;
  bit returning[N];
  bit force_snp_loss = 0;
  int reuse_trk = -1;
  bit [33:0] reuse_snoops[$];

  // Counters
  int n_alloc = 0, n_free = 0, n_tmo_ev = 0, n_stray_inj = 0, n_stray_ev = 0;
  int n_loss = 0, n_bia_req = 0, n_bia_done = 0, n_berr_req = 0, n_berr_done = 0;
  int n_berr_drop = 0;
  int n_berr_bi_wait = 0;
  int n_replay_inj = 0, n_pass = 0, n_victim_wb = 0, n_pin_checks = 0;
  int n_close_wr = 0, n_close_snp = 0;
  int n_fenced = 0;
  int n_unconfirmed_upgrade = 0;
  int random_upgrades = 0;
  int lat_first = -1;
  bit directed = 1;
  bit gen_on = 0;
  int loss_pct = 0;
  int max_step = 0;
  int unsigned last_line_free = 0;
  bit [36:0] chain_line;
  bit chain_mode = 0;
  int chain_steps = 0;
  int unsigned alloc_cycle;

  bit bia_pending[8];
  bit berr_pending[32];

  // CleanShared cases of the tracker timeout. The watched tracker's memory write can be left
  // unanswered, and its writes and its Comp are recorded. The agent sends nothing else.
  localparam bit [6:0] CLEAN_AGENT = 7'd37;
  int clean_trk = -1;
  bit clean_write_drop = 0;
  int clean_buffer_writes = 0;
  int clean_comps = 0;
  bit [1:0] clean_comp_err;
  bit [8:0] clean_comp_htid;

  // Owner 4 answers the watched CleanShared's snoops: UC with its dirty line home, and I
  // without data to the recall. Its write can be answered with a B error, and its requester
  // fenced once its snoop (1) or its memory write (2) has left.
  bit clean_owner_answers = 0;
  bit clean_write_err = 0;
  // The owner answers I without data, or its SnpData never comes
  bit clean_no_data = 0;
  bit clean_data_lost = 0;
  int clean_llc_writes = 0;
  int clean_fence_at = 0;
  bit [3:0] clean_snoop_opcodes[$];

  // Restore pass watched by line, and whether it yielded
  bit [36:0] restore_line;
  bit restore_watch = 0;
  bit restore_seen = 0;
  bit restore_dropped = 0;

  function automatic bit clean_write_lost(input int t);
    if (t != clean_trk || !clean_write_drop) return 0;
    t_loss[t] = 1;
    n_loss++;
    return 1;
  endfunction

  always @(posedge clk) begin
    if (rst_n && clean_trk >= 0) begin
      if (dir_p4_wq_valid && !dir_p4_wq_src_llc && int'(dir_p4_wq_trk) == clean_trk)
        clean_buffer_writes++;
      if (dir_p4_wq_valid && dir_p4_wq_src_llc && dir_p4_wq_notify &&
          int'(dir_p4_wq_trk) == clean_trk)
        clean_llc_writes++;
      if (trk_cmp_rsp_valid && cmp_trk_rsp_ready && trk_cmp_rsp_tgt == CLEAN_AGENT) begin
        clean_comps++;
        clean_comp_err  = trk_cmp_rsp_err;
        clean_comp_htid = trk_cmp_rsp_htid;
      end
    end
  end

  // The line alone in SF way 0 of its set, out of its other SF ways and out of the LLC
  function automatic void place_line(input bit [36:0] l, input bit [1:0] state,
                                     input bit [4:0] owner, input bit [31:0] sharers);
    automatic int s = int'(l[SET_W-1:0]);
    for (int w = 0; w < WAYS; w++) begin
      if (sf_tag[s][w] == l) sf_v[s][w] = 0;
      if (llc_tag[s][w] == l) llc_v[s][w] = 0;
    end
    sf_v[s][0]   = 1;
    sf_tag[s][0] = l;
    sf_st[s][0]  = state;
    sf_own[s][0] = owner;
    sf_sh[s][0]  = sharers;
    sf_unc[s][0] = 0;
  endfunction

  task automatic clean_case(input bit [36:0] l, input bit drop, input bit silent, output int writes,
                            output int comps, output bit [1:0] err);
    clean_trk = free_pool[0];
    clean_write_drop = drop;
    clean_buffer_writes = 0;
    clean_llc_writes = 0;
    clean_comps = 0;
    force_snp_loss = silent;
    alloc_req(VH_REQ_CLEAN_SHARED, CLEAN_AGENT, l, 3'd6, 0, clean_trk);
    drain(20000);
    writes = clean_buffer_writes;
    comps = clean_comps;
    err = clean_comp_err;
    clean_trk = -1;
    clean_write_drop = 0;
    force_snp_loss = 0;
  endtask

  // A restore pass of the line from write-queue slot 3, once the line's trackers are done
  task automatic restore_case(input bit [36:0] l, output bit seen, output bit dropped);
    int w = 0;
    restore_line  = l;
    restore_watch = 1;
    restore_seen  = 0;
    @(negedge clk);
    mem_p0_req_valid = 1;
    mem_p0_req_slot  = 5'd3;
    mem_p0_req_sla   = l;
    n_berr_req++;
    while (!restore_seen && w < 2000) begin
      @(posedge clk);
      w++;
    end
    seen = restore_seen;
    dropped = restore_dropped;
    restore_watch = 0;
  endtask

  // CleanShared of a line that core 4 holds in U, whose memory write then fails, followed by
  // the restore pass of that write. An owner that answered is recalled, and the restore puts
  // the poisoned line back. A silent owner stays listed, and the CleanShared puts the poisoned
  // line into the LLC dirty itself, so the restore yields to that copy.
  task automatic clean_failed_write(input string name, input int line, input bit silent,
                                    input bit write_err, input int fence_at, input int want_snoops);
    automatic bit [36:0] l = line_sla(line);
    automatic int s = int'(l[SET_W-1:0]);
    automatic int writes, comps;
    automatic bit [1:0] err;
    automatic bit seen, dropped;
    automatic bit owner_left, llc_dirty;
    place_line(l, VH_SF_U, 5'd4, 32'd1 << 4);
    clean_owner_answers = !silent;
    clean_write_err = write_err;
    clean_fence_at = fence_at;
    clean_snoop_opcodes.delete();
    clean_case(l, !write_err, silent, writes, comps, err);
    owner_left = !sf_v[s][0] || !(sf_st[s][0] == VH_SF_U || sf_st[s][0] == VH_SF_O);
    llc_dirty  = 0;
    for (int w = 0; w < WAYS; w++)
      if (llc_v[s][w] && llc_tag[s][w] == l && llc_d[s][w]) llc_dirty = 1;
    if (comps != 1 || err != VH_ERR_DERR)
      fail($sformatf("%s: %0d Comps, err %0d", name, comps, err));
    if (fence_at != 0 && clean_comp_htid != 9'd0)
      fail($sformatf("%s: Comp htid %h, expected 0", name, clean_comp_htid));
    if (clean_snoop_opcodes.size() != want_snoops ||
        (want_snoops == 2 && clean_snoop_opcodes[1] != VH_SNP_UNIQUE))
      fail($sformatf("%s: snoops %p, expected %0d", name, clean_snoop_opcodes, want_snoops));
    if (silent) begin
      if (owner_left || sf_own[s][0] != 5'd4)
        fail($sformatf("%s: silent core 4 no longer listed as owner", name));
      if (!llc_dirty) fail($sformatf("%s: poisoned line not in the LLC dirty", name));
    end else begin
      if (!owner_left)
        fail($sformatf("%s: core 4 still listed as owner (SF state %0d)", name, sf_st[s][0]));
      if (llc_dirty) fail($sformatf("%s: LLC dirty after a recall without data", name));
    end
    restore_case(l, seen, dropped);
    if (!seen) fail($sformatf("%s: no restore pass", name));
    else if (dropped != silent)
      fail($sformatf("%s: restore pass %s", name, dropped ? "yielded" : "filled"));
    $display("%s: snoops %p, SF valid %0d state %0d sharers %h, LLC dirty %0d, restore %s", name,
             clean_snoop_opcodes, sf_v[s][0], sf_st[s][0], sf_sh[s][0], llc_dirty,
             dropped ? "yielded" : "filled");
    clean_owner_answers = 0;
    clean_write_err = 0;
    clean_fence_at = 0;
    fence_nodes = 0;
    sf_v[s][0] = 0;
    sf_unc[s][0] = 0;
  endtask

  // Writeback whose WrData never comes, from core 4 beside core 5. The LLC writes of the line
  // are counted, and the line must end with the writer unlisted and the other core as it was.
  bit force_wr_loss = 0;
  bit [36:0] wb_line;
  int wb_llc_writes = 0;
  bit wb_llc_dirty;

  always @(posedge clk)
    if (rst_n && dir_p4_valid && dir_p4_kind == VH_OPK_REQ && dir_p4_sla == wb_line &&
        dir_p4_lld_wr_valid) begin
      wb_llc_writes++;
      wb_llc_dirty = dir_p4_llt_dirty;
    end

  task automatic writeback_lost(input string name, input int line, input bit [4:0] opc,
                                input bit [1:0] state, input bit [4:0] owner, input bit llc_hit,
                                input bit want_write);
    automatic bit [36:0] l = line_sla(line);
    automatic int s = int'(l[SET_W-1:0]);
    automatic int tmo = n_tmo_ev;
    place_line(l, state, owner, (32'd1 << 4) | (32'd1 << 5));
    llc_v[s][0] = llc_hit;
    llc_tag[s][0] = l;
    llc_d[s][0] = 1;
    wb_line = l;
    wb_llc_writes = 0;
    force_wr_loss = 1;
    alloc_req(opc, 7'd4, l, 3'd6);
    drain(20000);
    force_wr_loss = 0;
    wb_line = '0;
    if (n_tmo_ev == tmo) fail($sformatf("%s: WrData wait not timed out", name));
    if (want_write && !(wb_llc_writes == 1 && wb_llc_dirty))
      fail($sformatf("%s: poisoned line not written into the LLC dirty", name));
    if (!want_write && wb_llc_writes != 0)
      fail($sformatf("%s: lost data written into the LLC", name));
    if (!sf_v[s][0] || sf_sh[s][0] != (32'd1 << 5))
      fail($sformatf("%s: sharers %h, expected core 5 alone", name, sf_sh[s][0]));
    if (state == VH_SF_U && owner == 5'd5 && !(sf_st[s][0] == VH_SF_U && sf_own[s][0] == 5'd5))
      fail($sformatf("%s: owner 5 lost (SF state %0d)", name, sf_st[s][0]));
    $display("%s: %0d LLC writes, SF state %0d sharers %h", name, wb_llc_writes, sf_st[s][0],
             sf_sh[s][0]);
    sf_v[s][0]  = 0;
    llc_v[s][0] = 0;
  endtask

  // CleanShared of a line that core 4 holds in U beside a dirty LLC copy. Core 4 answers I
  // without data, so the LLC copy goes to memory and is marked clean, or sends its dirty line,
  // which goes to memory while the older LLC copy is dropped.
  task automatic clean_llc_owner(input string name, input int line, input bit no_data);
    automatic bit [36:0] l = line_sla(line);
    automatic int s = int'(l[SET_W-1:0]);
    automatic int writes, comps;
    automatic bit [1:0] err;
    automatic bit llc_valid = 0, llc_dirty = 0;
    place_line(l, VH_SF_U, 5'd4, 32'd1 << 4);
    llc_v[s][0] = 1;
    llc_tag[s][0] = l;
    llc_d[s][0] = 1;
    clean_owner_answers = 1;
    clean_no_data = no_data;
    clean_case(l, 0, 0, writes, comps, err);
    for (int w = 0; w < WAYS; w++)
      if (llc_v[s][w] && llc_tag[s][w] == l) begin
        llc_valid = 1;
        llc_dirty = llc_d[s][w];
      end
    if (comps != 1 || err != VH_ERR_OK) fail($sformatf("%s: %0d Comps, err %0d", name, comps, err));
    if (no_data && !(clean_llc_writes == 1 && writes == 0 && llc_valid && !llc_dirty))
      fail($sformatf(
           "%s: %0d LLC and %0d buffer writes, LLC valid %0d dirty %0d",
           name,
           clean_llc_writes,
           writes,
           llc_valid,
           llc_dirty
           ));
    if (!no_data && !(clean_llc_writes == 0 && writes == 1 && !llc_valid))
      fail($sformatf(
           "%s: %0d LLC and %0d buffer writes, LLC valid %0d",
           name,
           clean_llc_writes,
           writes,
           llc_valid
           ));
    $display("%s: %0d LLC and %0d buffer writes, LLC valid %0d dirty %0d", name, clean_llc_writes,
             writes, llc_valid, llc_dirty);
    clean_owner_answers = 0;
    clean_no_data = 0;
    sf_v[s][0] = 0;
    sf_unc[s][0] = 0;
    for (int w = 0; w < WAYS; w++) if (llc_tag[s][w] == l) llc_v[s][w] = 0;
  endtask

  // CleanShared whose owner 4 answers UC with its data promised home and never sends it, and
  // whose memory write then fails. Core 4 still owes SnpData with the tracker's HTID, so it is
  // not recalled. It stays the owner, and the poisoned line goes into the LLC dirty.
  task automatic clean_owner_data_lost(input string name, input int line);
    automatic bit [36:0] l = line_sla(line);
    automatic int s = int'(l[SET_W-1:0]);
    automatic int writes, comps;
    automatic bit [1:0] err;
    automatic bit llc_dirty = 0;
    place_line(l, VH_SF_U, 5'd4, 32'd1 << 4);
    clean_owner_answers = 1;
    clean_data_lost = 1;
    clean_write_err = 1;
    clean_snoop_opcodes.delete();
    clean_case(l, 0, 0, writes, comps, err);
    for (int w = 0; w < WAYS; w++)
      if (llc_v[s][w] && llc_tag[s][w] == l && llc_d[s][w]) llc_dirty = 1;
    if (comps != 1 || err != VH_ERR_DERR)
      fail($sformatf("%s: %0d Comps, err %0d", name, comps, err));
    if (writes != 1) fail($sformatf("%s: %0d memory writes, expected 1", name, writes));
    if (clean_snoop_opcodes.size() != 1)
      fail($sformatf("%s: snoops %p, expected the SnpCleanShared alone", name, clean_snoop_opcodes
           ));
    if (!(sf_v[s][0] && sf_st[s][0] == VH_SF_U && sf_own[s][0] == 5'd4))
      fail($sformatf("%s: core 4 no longer listed as owner (SF state %0d)", name, sf_st[s][0]));
    if (!llc_dirty) fail($sformatf("%s: poisoned line not in the LLC dirty", name));
    $display("%s: snoops %p, SF state %0d, LLC dirty %0d", name, clean_snoop_opcodes, sf_st[s][0],
             llc_dirty);
    clean_owner_answers = 0;
    clean_data_lost = 0;
    clean_write_err = 0;
    sf_v[s][0] = 0;
    sf_unc[s][0] = 0;
    for (int w = 0; w < WAYS; w++) if (llc_tag[s][w] == l) llc_v[s][w] = 0;
  endtask

  // Core 4 owns the line and answers the snoop of a request from core 2 with I, its dirty data
  // promised home. That data never comes, so the line must go into the LLC dirty with the
  // poison of the closed buffer, or memory's older copy would be read later without poison.
  int promise_trk = -1;

  task automatic promised_data_lost(input string name, input int line, input bit [4:0] opc,
                                    input bit [1:0] state, input bit [31:0] sharers,
                                    input bit llc_hit, input bit [31:0] want_sharers);
    automatic bit [36:0] l = line_sla(line);
    automatic int s = int'(l[SET_W-1:0]);
    automatic int tmo = n_tmo_ev;
    place_line(l, state, 5'd4, sharers);
    llc_v[s][0] = llc_hit;
    llc_tag[s][0] = l;
    llc_d[s][0] = 0;
    wb_line = l;
    wb_llc_writes = 0;
    promise_trk = free_pool[0];
    alloc_req(opc, 7'd2, l, (opc >= VH_REQ_ATOM_ADD) ? 3'd3 : 3'd6, 0, promise_trk);
    drain(20000);
    promise_trk = -1;
    wb_line = '0;
    if (n_tmo_ev == tmo) fail($sformatf("%s: SnpData wait not timed out", name));
    if (!(wb_llc_writes == 1 && wb_llc_dirty))
      fail($sformatf("%s: %0d LLC writes, expected the poisoned line dirty", name, wb_llc_writes));
    if (want_sharers == 0 ? (sf_v[s][0] && sf_sh[s][0] != 0) :
        !(sf_v[s][0] && sf_st[s][0] == VH_SF_S && sf_sh[s][0] == want_sharers))
      fail($sformatf(
           "%s: SF state %0d sharers %h, expected S with %h",
           name,
           sf_st[s][0],
           sf_sh[s][0],
           want_sharers
           ));
    $display("%s: %0d LLC writes, SF valid %0d state %0d sharers %h", name, wb_llc_writes,
             sf_v[s][0], sf_st[s][0], sf_sh[s][0]);
    sf_v[s][0]   = 0;
    sf_unc[s][0] = 0;
    for (int w = 0; w < WAYS; w++) if (llc_tag[s][w] == l) llc_v[s][w] = 0;
  endtask

  // Holds of the slice's own messages: RSP credit until a cycle, DAT credit for streamed
  // reads, WrData sent only once the DBID response has left, and the later passes of one
  // tracker replayed until a cycle once it has snooped
  int unsigned rsp_hold_until = 0;
  int sent_hold = 0;
  bit wr_after_dbid = 0;
  bit wr_after_dbid_due[N];
  int replay_trk = -1;
  bit replay_armed = 0;
  int unsigned replay_until = 0;

  function automatic bit [36:0] line_sla(input int n);
    // three lines per set
    return {32'(n / SETS + 1), 5'(0)} | 37'(n % SETS);
  endfunction

  function automatic bit needs_ack(input bit [4:0] opc);
    return opc == VH_REQ_RD_SHARED || opc == VH_REQ_RD_UNIQUE || opc == VH_REQ_UPGRADE ||
        opc == VH_REQ_EXCL_LOAD || opc == VH_REQ_EXCL_STORE || opc == VH_REQ_PREFETCH;
  endfunction

  function automatic bit [80:0] make_flit(input bit [4:0] opc, input bit [6:0] src,
                                          input bit [36:0] sla, input bit [2:0] size,
                                          input bit [5:0] off);
    bit [80:0] f = '0;
    bit [47:0] pa = {sla, 5'd0, off};
    f[VH_REQ_OPC_LSB+:5]   = opc;
    f[VH_REQ_SRC_LSB+:7]   = src;
    f[VH_REQ_TXN_LSB+:8]   = 8'($urandom);
    f[VH_REQ_SIZE_LSB+:3]  = size;
    f[VH_REQ_ADDR_LSB+:48] = pa;
    return f;
  endfunction

  // Random request, a core or an I/O agent depending on the opcode
  task automatic pick_req(output bit [4:0] opc, output bit [6:0] src, output bit [2:0] size);
    int r = $urandom % 100;
    size = 3'd6;
    src  = 7'($urandom % 8);
    if (r < 18) opc = VH_REQ_RD_SHARED;
    else if (r < 28) opc = VH_REQ_RD_UNIQUE;
    else if (r < 34) opc = VH_REQ_UPGRADE;
    else if (r < 42) opc = VH_REQ_WB_DIRTY;
    else if (r < 46) opc = VH_REQ_WB_CLEAN;
    else if (r < 50) opc = VH_REQ_EVICT;
    else if (r < 53) opc = VH_REQ_CLEAN_SHARED;
    else if (r < 56) opc = VH_REQ_MAKE_INVALID;
    else if (r < 60) opc = VH_REQ_EXCL_LOAD;
    else if (r < 63) opc = VH_REQ_EXCL_STORE;
    else if (r < 66) opc = VH_REQ_PREFETCH;
    else if (r < 74) begin
      opc = VH_REQ_RD_NOSNP;
      src = 7'(32 + $urandom % 2);
    end else if (r < 80) begin
      opc = VH_REQ_WR_NOSNP_FULL;
      src = 7'(32 + $urandom % 2);
    end else if (r < 86) begin
      opc  = VH_REQ_WR_NOSNP_PTL;
      src  = 7'(32 + $urandom % 2);
      size = 3'($urandom % 7);
    end else begin
      opc  = 5'(VH_REQ_ATOM_ADD + $urandom % 7);
      size = chance(50) ? 3'd2 : 3'd3;
      if (chance(30)) src = 7'(32 + $urandom % 2);
    end
  endtask

  // Expected pin mask of a set from the model
  function automatic bit [15:0] model_pin(input int s, input bit sf);
    bit [15:0] m = 0;
    for (int t = 0; t < N; t++) begin
      if (!t_busy[t] || int'(t_sla[t][SET_W-1:0]) != s) continue;
      if (sf && t_psf_v[t]) m[t_psf_w[t]] = 1;
      if (!sf && t_pllt_v[t]) m[t_pllt_w[t]] = 1;
    end
    return m;
  endfunction

  // Completion order on a line: the first completion flit of a tracker leaves only after every
  // older tracker of the line has sent its own. An I/O write completes with its CompDBIDResp,
  // which may pass older trackers.
  function automatic void completion_out(input int t);
    bit io_write = t_opc[t] == VH_REQ_WR_NOSNP_FULL || t_opc[t] == VH_REQ_WR_NOSNP_PTL;
    if (!t_busy[t] || t_done[t]) return;
    t_done[t] = 1;
    if (io_write) return;
    foreach (line_q[t_sla[t]][k]) begin
      automatic int older = line_q[t_sla[t]][k];
      if (older == t) break;
      if (!t_done[older])
        fail($sformatf(
             "tracker %0d (op %0h) completes before older tracker %0d (op %0h)",
             t,
             t_opc[t],
             older,
             t_opc[older]
             ));
    end
  endfunction

  // Decision table for a tracker's first written pass, from the SF and LLC state it saw
  function automatic void check_first(input int t, input bit second);
    bit [4:0] opc = t_opc[t];
    bit [6:0] src = t_src[t];
    bit core = src < 32;
    bit [31:0] rb = core ? (32'd1 << src[4:0]) : 32'd0;
    bit hit = p4_look.sf_hit;
    bit [31:0] hold = hit ? p4_ssh : 32'd0;
    bit [31:0] oth = hold & ~rb;
    bit own_oth = hit && (p4_sst == VH_SF_U || p4_sst == VH_SF_O) && !(core && p4_sown == src[4:0]);
    bit lh = p4_look.llc_hit;
    bit ld = lh && p4_ld;
    bit listed = (hold & rb) != 0;
    bit unconfirmed = hit && p4_sunc;
    // An Upgrade or ExclStore from a listed core of an unconfirmed line is served as
    // ReadUnique, and a requester that the SF lists as owner is snooped as well
    bit confirmed_listed = listed && !unconfirmed;
    bit owner_self = hit && (p4_sst == VH_SF_U || p4_sst == VH_SF_O) && core && p4_sown == src[4:0];
    bit [31:0] unique_vec = oth | (owner_self ? rb : 32'd0);
    string who = $sformatf("tracker %0d op %0h", t, opc);
    if ((opc == VH_REQ_UPGRADE || opc == VH_REQ_EXCL_STORE) && listed && unconfirmed)
      n_unconfirmed_upgrade++;
    case (opc)
      VH_REQ_RD_SHARED, VH_REQ_EXCL_LOAD, VH_REQ_PREFETCH: begin
        if (own_oth) begin
          if (!(dir_p4_snp_valid && dir_p4_snp_opc == VH_SNP_SHARED_FWD &&
                dir_p4_snp_vec == (32'd1 << p4_sown) && dir_p4_snp_fwd_node == src))
            fail({who, ": no forwarding snoop to the owner"});
        end else if (oth != 0 && !lh) begin
          if (!(dir_p4_snp_valid && dir_p4_snp_opc == VH_SNP_SHARED_FWD && $countones(
                  dir_p4_snp_vec
              ) == 1 && (dir_p4_snp_vec & ~oth) == 0))
            fail({who, ": no forwarding snoop to a sharer"});
        end else if (lh) begin
          if (!(dir_p4_lld_rd_valid && dir_p4_lld_rd_dst == VH_DST_EGR && !dir_p4_mem_rd_valid &&
                trk_cmp_hdr_valid && trk_cmp_hdr_resp == VH_ST_SC && !dir_p4_snp_valid))
            fail({who, ": LLC hit not read shared to the requester"});
          if (!(dir_p4_sf_op != VH_AOP_NOP && dir_p4_sf_state == VH_SF_S &&
                dir_p4_sf_sharers == (hold | rb)))
            fail({who, ": requester not added as sharer"});
        end else begin
          if (!(dir_p4_mem_rd_valid && dir_p4_mem_rd_dst == VH_DST_EGR && trk_cmp_hdr_valid &&
                trk_cmp_hdr_resp == VH_ST_UC))
            fail({who, ": miss not read unique from memory"});
          if (!(dir_p4_sf_state == VH_SF_U && dir_p4_sf_owner == src[4:0] &&
                dir_p4_sf_sharers == rb))
            fail({who, ": requester not made owner"});
        end
        if ((opc == VH_REQ_EXCL_LOAD) != dir_p4_excl_set_valid) fail({who, ": monitor set"});
        if (dir_p4_excl_clr_valid != (!own_oth && oth == 0 && !lh))
          fail({who, ": monitors cleared other than for a unique grant"});
      end
      VH_REQ_RD_UNIQUE: begin
        if (!dir_p4_excl_clr_valid) fail({who, ": monitors not cleared"});
        if (oth != 0) begin
          if (own_oth && oth == (32'd1 << p4_sown)) begin
            if (!(dir_p4_snp_valid && dir_p4_snp_opc == VH_SNP_UNIQUE_FWD))
              fail({who, ": no SnpUniqueFwd"});
          end else if (!(dir_p4_snp_valid && dir_p4_snp_opc == VH_SNP_UNIQUE &&
                         dir_p4_snp_vec == oth))
            fail({who, ": other holders not invalidated"});
          if (dir_p4_lld_rd_valid || dir_p4_mem_rd_valid) fail({who, ": data before the answers"});
        end else if (lh) begin
          if (!(dir_p4_lld_rd_valid && trk_cmp_hdr_valid &&
                trk_cmp_hdr_resp == ((ld || p4_wq_match) ? VH_ST_UD : VH_ST_UC) &&
                dir_p4_llt_op == VH_AOP_INV))
            fail({who, ": LLC copy not passed and dropped"});
        end else if (!(dir_p4_mem_rd_valid && trk_cmp_hdr_valid && trk_cmp_hdr_resp == VH_ST_UC))
          fail({who, ": miss not read from memory"});
      end
      VH_REQ_RD_NOSNP: begin
        if (own_oth) begin
          if (!(dir_p4_snp_valid && dir_p4_snp_opc == VH_SNP_ONCE)) fail({who, ": no SnpOnce"});
        end else if (!((lh ? dir_p4_lld_rd_valid : dir_p4_mem_rd_valid) && trk_cmp_hdr_valid &&
                       trk_cmp_hdr_resp == VH_ST_I))
          fail({who, ": data not read for the agent"});
        if (dir_p4_sf_op != VH_AOP_NOP) fail({who, ": SF changed"});
      end
      VH_REQ_MAKE_INVALID: begin
        if (hold != 0 && !(dir_p4_snp_valid && dir_p4_snp_opc == VH_SNP_MAKE_INVALID &&
                           dir_p4_snp_vec == hold))
          fail({who, ": holders not invalidated"});
        if (lh && dir_p4_llt_op != VH_AOP_INV) fail({who, ": LLC copy kept"});
      end
      VH_REQ_CLEAN_SHARED: begin
        if (hit && (p4_sst == VH_SF_U || p4_sst == VH_SF_O)) begin
          if (!(dir_p4_snp_valid && dir_p4_snp_opc == VH_SNP_CLEAN_SHARED &&
                dir_p4_snp_vec == (32'd1 << p4_sown)))
            fail({who, ": no SnpCleanShared"});
        end else if (ld && !(dir_p4_wq_valid && dir_p4_wq_src_llc && dir_p4_wq_notify))
          fail({who, ": dirty LLC copy not written"});
      end
      VH_REQ_UPGRADE: begin
        if (!dir_p4_excl_clr_valid) fail({who, ": monitors not cleared"});
        if (confirmed_listed && oth != 0) begin
          if (!(dir_p4_snp_valid && dir_p4_snp_opc == VH_SNP_MAKE_INVALID && dir_p4_snp_vec == oth))
            fail({who, ": other holders not invalidated"});
        end else if (confirmed_listed) begin
          if (dir_p4_snp_valid || !(dir_p4_sf_state == VH_SF_U && dir_p4_sf_sharers == rb))
            fail({who, ": listed requester not made owner"});
          if (lh && dir_p4_llt_op != VH_AOP_INV) fail({who, ": LLC copy kept"});
        end else if (own_oth && oth == (32'd1 << p4_sown)) begin
          if (!(dir_p4_snp_valid && dir_p4_snp_opc == VH_SNP_UNIQUE_FWD))
            fail({who, ": no SnpUniqueFwd"});
        end else if (unique_vec != 0) begin
          if (!(dir_p4_snp_valid && dir_p4_snp_opc == VH_SNP_UNIQUE &&
                dir_p4_snp_vec == unique_vec))
            fail({who, ": holders not invalidated before the data"});
        end else if (!(lh ? dir_p4_lld_rd_valid : dir_p4_mem_rd_valid))
          fail({who, ": requester not given data"});
      end
      VH_REQ_EXCL_STORE: begin
        if (!p4_op.excl_ok) begin
          if (dir_p4_snp_valid || dir_p4_excl_clr_valid || dir_p4_sf_op != VH_AOP_NOP ||
              dir_p4_llt_op != VH_AOP_NOP || dir_p4_lld_rd_valid || dir_p4_mem_rd_valid)
            fail({who, ": failed store changed state"});
        end else begin
          if (!dir_p4_excl_clr_valid) fail({who, ": monitors not cleared"});
          if (confirmed_listed && oth != 0) begin
            if (!(dir_p4_snp_valid && dir_p4_snp_opc == VH_SNP_MAKE_INVALID &&
                  dir_p4_snp_vec == oth))
              fail({who, ": other holders not invalidated"});
          end else if (confirmed_listed) begin
            if (dir_p4_snp_valid || !(dir_p4_sf_state == VH_SF_U && dir_p4_sf_sharers == rb))
              fail({who, ": listed requester not made owner"});
          end else if (unique_vec != 0) begin
            // Never forwarded, the home sends the data with EXOK
            if (!(dir_p4_snp_valid && dir_p4_snp_opc == VH_SNP_UNIQUE &&
                  dir_p4_snp_vec == unique_vec))
              fail({who, ": store not served by invalidation"});
          end else if (!((lh ? dir_p4_lld_rd_valid : dir_p4_mem_rd_valid) && trk_cmp_hdr_valid &&
                         trk_cmp_hdr_err == VH_ERR_EXOK))
            fail({who, ": unlisted store not given data with EXOK"});
        end
      end
      VH_REQ_EVICT, VH_REQ_WB_DIRTY, VH_REQ_WB_CLEAN: begin
        if (opc != VH_REQ_EVICT && !second) begin
          if (dir_p4_sf_op != VH_AOP_NOP || dir_p4_llt_op != VH_AOP_NOP || dir_p4_lld_wr_valid)
            fail({who, ": state changed before the data"});
        end else if (!listed) begin
          if (!trk_ev_cnt[VH_EV_WB_UNLISTED]) fail({who, ": unlisted writer not logged"});
          if (dir_p4_lld_wr_valid || dir_p4_sf_op != VH_AOP_NOP)
            fail({who, ": unlisted writer changed state"});
        end else begin
          if ((dir_p4_sf_op == VH_AOP_NOP) ||
              (dir_p4_sf_op != VH_AOP_INV && (dir_p4_sf_sharers & rb) != 0))
            fail({who, ": writer still listed"});
          // Lost WrData is written poisoned only for the listed owner's dirty line
          if (opc == VH_REQ_WB_DIRTY && !t_inval[t] && (!t_wrloss[t] || owner_self) &&
              !(dir_p4_lld_wr_valid && dir_p4_llt_dirty && dir_p4_llt_op != VH_AOP_NOP))
            fail({who, ": dirty data not kept in the LLC"});
          if ((t_inval[t] || opc == VH_REQ_EVICT ||
               (t_wrloss[t] && !(opc == VH_REQ_WB_DIRTY && owner_self))) && dir_p4_lld_wr_valid)
            fail({who, ": dropped data written"});
          if (opc == VH_REQ_WB_CLEAN && lh && dir_p4_lld_wr_valid)
            fail({who, ": clean hit rewritten"});
        end
      end
      VH_REQ_WR_NOSNP_FULL, VH_REQ_WR_NOSNP_PTL: begin
        if (hold != 0) begin
          if (!(dir_p4_snp_valid && dir_p4_snp_opc == VH_SNP_UNIQUE && dir_p4_snp_vec == hold))
            fail({who, ": holders not invalidated"});
        end else if (opc == VH_REQ_WR_NOSNP_FULL) begin
          if (!(lh ? (dir_p4_lld_wr_valid && dir_p4_llt_dirty) :
                     (dir_p4_wq_valid && !dir_p4_wq_src_llc && dir_p4_wq_notify)))
            fail({who, ": full write not placed"});
        end else if (!(lh ? (dir_p4_lld_rd_valid && dir_p4_lld_rd_dst == VH_DST_BUF) :
                            (dir_p4_mem_rd_valid && dir_p4_mem_rd_dst == VH_DST_BUF)))
          fail({who, ": partial write not merged"});
      end
      default: begin
        if (opc >= VH_REQ_ATOM_ADD && t_wrloss[t]) begin
          if (dir_p4_snp_valid || dir_p4_lld_wr_valid || dir_p4_wq_valid || dir_p4_lld_rd_valid ||
              dir_p4_mem_rd_valid || dir_p4_sf_op != VH_AOP_NOP || dir_p4_llt_op != VH_AOP_NOP)
            fail({who, ": atomic without its operand touched the line"});
        end else if (opc >= VH_REQ_ATOM_ADD) begin
          if (hold != 0 && !(dir_p4_snp_valid && dir_p4_snp_opc == VH_SNP_UNIQUE &&
                             dir_p4_snp_vec == hold))
            fail({who, ": copies not invalidated"});
          if (!(hit && (p4_sst == VH_SF_U || p4_sst == VH_SF_O)) &&
              !(lh ? (dir_p4_lld_rd_valid && dir_p4_lld_rd_dst == VH_DST_BUF) :
                     (dir_p4_mem_rd_valid && dir_p4_mem_rd_dst == VH_DST_BUF)))
            fail({who, ": line not read for the ALU"});
        end
      end
    endcase
  endfunction

  // Commit of a read after its forwarding snoop: the home supplies the line when nobody
  // forwarded, unique only when memory is the source and no other copy remains
  function automatic void check_read_commit(input int t);
    bit [6:0] src = t_src[t];
    bit [31:0] rb = (src < 32) ? (32'd1 << src[4:0]) : 32'd0;
    bit [31:0] hold = p4_look.sf_hit ? p4_ssh : 32'd0;
    bit [31:0] rest = ((hold & ~t_snp_tgt[t]) | t_a_keep[t]) & ~rb;
    bit uc = !t_a_fwd[t] && !t_a_dhome[t] && !p4_look.llc_hit && rest == 0 && !t_a_own_v[t];
    string who = $sformatf("tracker %0d read commit", t);
    if (dir_p4_excl_clr_valid != uc) fail({who, ": monitor clear"});
    if (dir_p4_excl_set_valid != (uc && t_opc[t] == VH_REQ_EXCL_LOAD)) fail({who, ": monitor set"});
    if (t_a_fwd[t]) begin
      if (trk_cmp_hdr_valid && trk_cmp_hdr_trk == 6'(t)) fail({who, ": data after forwarding"});
    end else if (!(trk_cmp_hdr_valid && trk_cmp_hdr_trk == 6'(t) &&
                   trk_cmp_hdr_resp == (uc ? VH_ST_UC : VH_ST_SC)))
      fail({who, ": granted state"});
  endfunction

  // Everything the testbench drives or remembers goes back to idle in reset
  function automatic void model_reset();
    sched.delete();
    rsp_sent_due = 0;
    req_q.delete();
    line_q.delete();
    free_pool.delete();
    for (int t = 0; t < N; t++) begin
      t_busy[t] = 0;
      t_gen[t] = 0;
      t_psf_v[t] = 0;
      t_pllt_v[t] = 0;
      dat_armed[t] = 0;
      wr_arm_due[t] = 0;
      closed[t] = 0;
      snp_lost[t] = 0;
      snp_aborted[t] = 0;
      for (int g = 0; g < 4; g++) owes[t][g] = 0;
      returning[t] = 0;
      free_pool.push_back(t);
    end
    for (int b = 0; b < 8; b++) bia_pending[b] = 0;
    for (int b = 0; b < 32; b++) berr_pending[b] = 0;
    for (int st = 0; st < SETS; st++)
    for (int w = 0; w < WAYS; w++) begin
      sf_v[st][w]  = 0;
      llc_v[st][w] = 0;
    end
    p2_op = '{default: 0};
    p3_op = '{default: 0};
    p4_op = '{default: 0};
  endfunction

  // Main clocked model
  always @(posedge clk) begin
    if (!rst_n) begin
      last_alloc = 0;
      ing_rsp_valid <= 0;
      snp_trk_done_valid <= 0;
      snp_trk_owed <= 0;
      dbuf_trk_done_valid <= 0;
      lld_trk_rd_done_valid <= 0;
      lld_wr_done_valid <= 0;
      mem_trk_rd_done_valid <= 0;
      mem_trk_rd_taken_valid <= 0;
      mem_trk_wr_done_valid <= 0;
      mem_trk_rd_dirty_valid <= 0;
      amo_trk_done_valid <= 0;
      cmp_trk_sent_valid <= 0;
      cmp_trk_rsp_sent_valid <= 0;
      sf_p0_req_valid <= 0;
      mem_p0_req_valid <= 0;
      ras_p0_req_valid <= 0;
    end else begin
      cycle <= cycle + 1;

      // default pulses
      if (arb_trk_alloc_valid) alloc_cycle = cycle;
      ing_rsp_valid <= 0;
      snp_trk_done_valid <= 0;
      dbuf_trk_done_valid <= 0;
      dbuf_trk_done_poison <= 0;
      lld_trk_rd_done_valid <= 0;
      lld_wr_done_valid <= 0;
      mem_trk_rd_done_valid <= 0;
      mem_trk_rd_taken_valid <= 0;
      mem_trk_rd_dirty_valid <= 0;
      mem_trk_wr_done_valid <= 0;
      mem_trk_wr_done_err <= 0;
      amo_trk_done_valid <= 0;
      cmp_trk_sent_valid <= 0;
      cmp_trk_rsp_sent_valid <= 0;
      cmp_trk_rsp_ready <= (chain_mode || chance(75)) && (cycle >= rsp_hold_until);
      cmp_trk_dat_ready <= chain_mode || chance(75);
      sf_bi_freed <= chance(3);

      // Pin export for the op now in P2
      if (p2_op.valid && dir_init_done) begin
        bit [15:0] es, el;
        es = model_pin(int'(p2_op.sla[SET_W-1:0]), 1);
        el = model_pin(int'(p2_op.sla[SET_W-1:0]), 0);
        n_pin_checks++;
        if (es != dir_p2_pin_sf) fail($sformatf("SF pins %h, model %h", dir_p2_pin_sf, es));
        if (el != dir_p2_pin_llt) fail($sformatf("LLC pins %h, model %h", dir_p2_pin_llt, el));
      end

      // Frees, counted when the entry reports its free. The tracker goes back to the pool
      // when the arbiter hears of it, which waits for any late SnpResp it is owed.
      if (trk_arb_free_valid) begin
        automatic int t = int'(trk_arb_free_idx);
        if (!returning[t]) fail($sformatf("tracker %0d given back twice", t));
        else if (snp_trk_owed[t]) fail($sformatf("tracker %0d given back while owed", t));
        returning[t] = 0;
        if (t == reuse_trk && reuse_back_at == 0) reuse_back_at = cycle;
        free_pool.push_back(t);
      end
      if (trk_mem_free_valid) begin
        automatic int t = int'(trk_mem_free_idx);
        n_free++;
        if (!t_busy[t]) fail($sformatf("free of idle tracker %0d", t));
        else begin
          returning[t] = 1;
          begin
            automatic int found = -1;
            foreach (line_q[t_sla[t]][k]) if (line_q[t_sla[t]][k] == t) found = k;
            if (found < 0) fail($sformatf("tracker %0d freed but never queued", t));
            else line_q[t_sla[t]].delete(found);
          end
          if (t_rd_dirty[t]) fail($sformatf("tracker %0d header never made dirty", t));
          if ((t_opc[t] == VH_REQ_WB_DIRTY || t_opc[t] == VH_REQ_WB_CLEAN ||
               t_opc[t] == VH_REQ_WR_NOSNP_FULL || t_opc[t] == VH_REQ_WR_NOSNP_PTL ||
               t_opc[t] == VH_REQ_EVICT || t_opc[t] == VH_REQ_CLEAN_SHARED ||
               t_opc[t] == VH_REQ_MAKE_INVALID) && t_rsp[t] != 1)
            fail($sformatf("tracker %0d op %0h sent %0d responses", t, t_opc[t], t_rsp[t]));
          if (t_opc[t] >= VH_REQ_ATOM_ADD && (t_rsp[t] != 1 || t_cdat[t] != 1))
            fail($sformatf("atomic %0d sent %0d responses, %0d data", t, t_rsp[t], t_cdat[t]));
          if (chain_mode && t_sla[t] == chain_line) begin
            if (last_line_free != 0 && int'(cycle - last_line_free) > max_step)
              max_step = int'(cycle - last_line_free);
            last_line_free = cycle;
            chain_steps++;
          end
          if (dat_armed[t]) fail($sformatf("tracker %0d freed with its buffer armed", t));
          if (wr_arm_due[t]) fail($sformatf("tracker %0d freed without its WrData arm", t));
          if (t_ack_sent[t] && !t_ack_got[t] && !t_loss[t] && !t_tmo[t])
            fail($sformatf("tracker %0d freed before its requester's CompAck", t));
          t_busy[t] = 0;
          t_gen[t] = t_gen[t] + 1;
          t_psf_v[t] = 0;
          t_pllt_v[t] = 0;
          dat_armed[t] = 0;
        end
      end

      // P1: once a younger tracker of a line has passed, no older one may pass again
      if (dir_p1_valid && dir_p1_kind == VH_OPK_REQ) begin
        automatic int t = int'(dut.u_p0.p1_idx);
        n_pass++;
        if (!t_busy[t]) fail($sformatf("pass of free tracker %0d", t));
        else begin
          if (dir_p1_sla != t_sla[t]) fail($sformatf("tracker %0d pass with wrong line", t));
          if (t_overtaken[t])
            fail($sformatf("tracker %0d passes after a younger tracker of its line", t));
          foreach (line_q[t_sla[t]][k]) begin
            if (line_q[t_sla[t]][k] == t) break;
            t_overtaken[line_q[t_sla[t]][k]] = 1;
          end
          if (dir_p1_src != t_src[t]) fail("P1 source");
        end
        if (lat_first < 0 && directed) lat_first = int'(cycle - alloc_cycle);
      end

      // P4: apply writes and check commands
      wb_arm_now = -1;
      if (p4_op.valid) begin
        automatic int s = int'(p4_op.sla[SET_W-1:0]);
        automatic
        bit
        expect_replay = (p4_op.kind == VH_OPK_REQ) &&
            (p4_op.sf_replay || p4_op.llt_replay || p4_op.bi_hit);
        if (p4_op.kind == VH_OPK_BIA) expect_replay = p4_op.llt_replay;
        // A restore waits for a back-invalidation of its line
        if (p4_op.kind == VH_OPK_BERR) begin
          expect_replay = p4_op.llt_replay || p4_op.bi_hit;
          if (p4_op.bi_hit) n_berr_bi_wait++;
        end
        if (expect_replay && dir_p4_valid) fail("replayed op wrote at P4");
        if (dir_p4_valid) begin
          if (dir_p4_sla != p4_op.sla) fail("P4 line");
          if (dir_p4_kind != p4_op.kind) fail("P4 kind");
          case (dir_p4_sf_op)
            VH_AOP_UPD: begin
              if (!p4_look.sf_hit) fail("SF UPD without hit");
              else begin
                sf_st[s][p4_look.sf_way]  = dir_p4_sf_state;
                sf_own[s][p4_look.sf_way] = dir_p4_sf_owner;
                sf_sh[s][p4_look.sf_way]  = dir_p4_sf_sharers;
                sf_unc[s][p4_look.sf_way] = dir_p4_sf_unconfirmed;
              end
            end
            VH_AOP_ALLOC: begin
              if (p4_look.sf_hit || !p4_look.sf_ok) fail("SF ALLOC on hit or without way");
              else begin
                sf_v[s][p4_look.sf_way]   = 1;
                sf_tag[s][p4_look.sf_way] = p4_op.sla;
                sf_st[s][p4_look.sf_way]  = dir_p4_sf_state;
                sf_own[s][p4_look.sf_way] = dir_p4_sf_owner;
                sf_sh[s][p4_look.sf_way]  = dir_p4_sf_sharers;
                sf_unc[s][p4_look.sf_way] = dir_p4_sf_unconfirmed;
              end
            end
            VH_AOP_INV: begin
              if (!p4_look.sf_hit) fail("SF INV without hit");
              else sf_v[s][p4_look.sf_way] = 0;
            end
            default: ;
          endcase
          case (dir_p4_llt_op)
            VH_AOP_UPD: begin
              if (!p4_look.llc_hit) fail("LLC UPD without hit");
              else llc_d[s][p4_look.llc_way] = dir_p4_llt_dirty;
            end
            VH_AOP_ALLOC: begin
              if (p4_look.llc_hit || !p4_look.llc_ok) fail("LLC ALLOC on hit or without way");
              else begin
                automatic bit vwb = p4_look.llc_vict && p4_look.llc_vict_d;
                if (vwb) begin
                  n_victim_wb++;
                  if (!(dir_p4_wq_valid && dir_p4_wq_src_llc && dir_p4_wq_line == vh_line_of_sla(
                          p4_look.llc_vict_sla, SLICE
                      ) && dir_p4_wq_way == 4'(p4_look.llc_way)))
                    fail("dirty LLC victim not written to memory");
                end
                llc_v[s][p4_look.llc_way]   = 1;
                llc_tag[s][p4_look.llc_way] = p4_op.sla;
                llc_d[s][p4_look.llc_way]   = dir_p4_llt_dirty;
              end
            end
            VH_AOP_INV: begin
              if (!p4_look.llc_hit) fail("LLC INV without hit");
              else llc_v[s][p4_look.llc_way] = 0;
            end
            default: ;
          endcase
          if (dir_p4_kind == VH_OPK_REQ) begin
            automatic int t = int'(p4_op.idx);
            if (t_npass[t] == 0) begin
              check_first(t, 0);
              if (t_opc[t] == VH_REQ_WB_DIRTY || t_opc[t] == VH_REQ_WB_CLEAN) wb_arm_now = t;
            end
            else if (t_npass[t] == 1 && t_snooped[t] && (t_opc[t] == VH_REQ_RD_SHARED ||
                     t_opc[t] == VH_REQ_EXCL_LOAD || t_opc[t] == VH_REQ_PREFETCH))
              check_read_commit(t);
            else if (t_npass[t] == 1 && (t_opc[t] == VH_REQ_WB_DIRTY || t_opc[t] == VH_REQ_WB_CLEAN))
              check_first(t, 1);
            t_npass[t]++;
            // Pins from this pass
            if (dir_p4_sf_op == VH_AOP_UPD || dir_p4_sf_op == VH_AOP_ALLOC ||
                (dir_p4_sf_op == VH_AOP_NOP && p4_look.sf_hit)) begin
              t_psf_v[t] = 1;
              t_psf_w[t] = 4'(p4_look.sf_way);
            end else if (dir_p4_sf_op == VH_AOP_INV) t_psf_v[t] = 0;
            if (dir_p4_llt_op == VH_AOP_UPD || dir_p4_llt_op == VH_AOP_ALLOC ||
                (dir_p4_llt_op == VH_AOP_NOP && p4_look.llc_hit)) begin
              t_pllt_v[t] = 1;
              t_pllt_w[t] = 4'(p4_look.llc_way);
            end else if (dir_p4_llt_op == VH_AOP_INV) t_pllt_v[t] = 0;
          end
          if (dir_p4_kind == VH_OPK_BIA) begin
            if (!(dir_p4_lld_wr_valid && dir_p4_lld_wr_buf == 7'(64 + dir_p4_bi) &&
                  !dir_p4_lld_wr_wq && dir_p4_llt_dirty))
              fail("back-invalidation pass without its dirty fill");
            if (bia_pending[dir_p4_bi]) n_bia_done++;
            bia_pending[dir_p4_bi] = 0;
          end
          // A dirty LLC copy or an SF owner is newer than the failed write
          if (dir_p4_kind == VH_OPK_BERR && restore_watch && p4_op.sla == restore_line) begin
            restore_seen = 1;
            restore_dropped = dir_p4_restore_drop_valid;
          end
          if (dir_p4_kind == VH_OPK_BERR) begin
            if ((p4_look.llc_hit && p4_ld) || (p4_look.sf_hit && (p4_sst == VH_SF_U || p4_sst == VH_SF_O))) begin
              if (!(dir_p4_restore_drop_valid && dir_p4_restore_drop_slot == p4_op.idx[4:0]))
                fail("restore pass over a newer owner not dropped");
              else if (dir_p4_lld_wr_valid || dir_p4_llt_op != VH_AOP_NOP || dir_p4_sf_op != VH_AOP_NOP)
                fail("dropped restore pass wrote the arrays");
              else begin
                if (berr_pending[p4_op.idx[4:0]]) n_berr_done++;
                berr_pending[p4_op.idx[4:0]] = 0;
                n_berr_drop++;
              end
            end else if (dir_p4_restore_drop_valid)
              fail("restore pass dropped without a newer owner");
            else if (!(dir_p4_lld_wr_valid && dir_p4_lld_wr_wq && dir_p4_llt_dirty))
              fail("restore pass without its fill");
            else begin
              if (berr_pending[dir_p4_lld_wr_buf[4:0]]) n_berr_done++;
              berr_pending[dir_p4_lld_wr_buf[4:0]] = 0;
            end
          end
          if (dir_p4_restore_drop_valid && dir_p4_kind != VH_OPK_BERR)
            fail("restore drop from another pass");
        end
      end

      // Data buffer arms, each checked against what the tracker should be expecting
      if (trk_dbuf_clr_valid != last_alloc || (last_alloc && trk_dbuf_clr_trk != last_alloc_idx))
        fail("buffer clear does not follow its allocation");
      last_alloc = arb_trk_alloc_valid;
      last_alloc_idx = arb_trk_alloc_idx;
      if (trk_dbuf_arm_valid) begin
        automatic int t = int'(trk_dbuf_arm_trk);
        automatic bit atomic = t_opc[t] >= VH_REQ_ATOM_ADD;
        if (!t_busy[t]) fail($sformatf("arm of free tracker %0d", t));
        if (trk_dbuf_arm_gen != t_gen[t]) fail("arm generation");
        case (trk_dbuf_arm_kind)
          ARM_WR_LINE, ARM_WR_OPND: begin
            if (!(wr_arm_due[t] || wb_arm_now == t))
              fail($sformatf("tracker %0d (op %0h) arms WrData it never asked for", t, t_opc[t]));
            else if ((trk_dbuf_arm_kind == ARM_WR_OPND) != atomic)
              fail($sformatf("tracker %0d (op %0h) arms the wrong WrData kind", t, t_opc[t]));
            if (dat_armed[t]) fail($sformatf("tracker %0d arms WrData over an open arm", t));
            wr_arm_due[t] = 0;
          end
          ARM_SNP_LINE: begin
            if (!(dir_p4_snp_valid && int'(dir_p4_snp_htid[5:0]) == t))
              fail($sformatf("tracker %0d arms SnpData without a snoop", t));
            if (dat_armed[t]) fail($sformatf("tracker %0d arms SnpData over an open arm", t));
          end
          default: begin
            if (!(dat_armed[t] && dat_kind[t] == ARM_SNP_LINE && !t_a_dhome[t]))
              fail($sformatf("tracker %0d disarms other than after a snoop without data", t));
          end
        endcase
        dat_kind[t] = trk_dbuf_arm_kind;
        dat_armed[t] = trk_dbuf_arm_kind != ARM_NONE;
        closed[t] = 0;
        if (trk_dbuf_arm_kind == 2'd1 || trk_dbuf_arm_kind == 2'd2) begin
          if (force_wr_loss || chance(loss_pct)) begin
            t_wrloss[t] = 1;
            t_loss[t]   = 1;
            n_loss++;
          end else if (wr_after_dbid) wr_after_dbid_due[t] = 1;
          else add(6 + $urandom % 25, K_DBUF, t);
        end
      end

      // Snoops
      if (dir_p4_snp_valid && int'(dir_p4_snp_htid[5:0]) == replay_trk && !replay_armed) begin
        replay_armed = 1;
        replay_until = cycle + 8 * TIMEOUT * TICK_DIV;
      end
      if (dir_p4_snp_valid) begin
        automatic int t = int'(dir_p4_snp_htid[5:0]);
        automatic
        bit
        fwd_snp = dir_p4_snp_opc == VH_SNP_SHARED_FWD || dir_p4_snp_opc == VH_SNP_UNIQUE_FWD;
        automatic bit clean_forced = t == clean_trk && clean_owner_answers;
        automatic bit promise_forced = t == promise_trk;
        automatic bit fwd = fwd_snp && !promise_forced && chance(75);
        automatic bit may_come = data_may_come(t, dir_p4_snp_opc);
        automatic bit clean_dhome = (dir_p4_snp_opc == VH_SNP_CLEAN_SHARED) && !clean_no_data;
        automatic
        bit
        dhome = clean_forced ? clean_dhome : promise_forced ? may_come : !fwd && may_come && chance(
            30
        );
        if (t == clean_trk) begin
          clean_snoop_opcodes.push_back(dir_p4_snp_opc);
          if (clean_fence_at == 1) fence_nodes[CLEAN_AGENT] = 1'b1;
        end
        if (may_come != (trk_dbuf_arm_valid && int'(trk_dbuf_arm_trk) == t &&
                         trk_dbuf_arm_kind == ARM_SNP_LINE))
          fail($sformatf(
               "tracker %0d (op %0h) snoop %0h %s its buffer",
               t,
               t_opc[t],
               dir_p4_snp_opc,
               may_come ? "without arming" : "arms"
               ));
        if (dir_p4_snp_htid[7:6] != t_gen[t]) fail("snoop generation");
        if ((dir_p4_snp_vec & owes[t][dir_p4_snp_htid[7:6]]) != 0)
          fail($sformatf(
               "tracker %0d snoops cores %h with HTID %h while they owe its SnpResp",
               t,
               dir_p4_snp_vec & owes[t][dir_p4_snp_htid[7:6]],
               dir_p4_snp_htid
               ));
        if (t == reuse_trk) reuse_snoops.push_back({dir_p4_snp_htid[7:6], dir_p4_snp_vec});
        if (dir_p4_snp_line != {t_sla[t], 5'd0}) fail("snoop line");
        snp_vec[t]   = dir_p4_snp_vec;
        t_snooped[t] = 1;
        if (fwd_snp) completion_out(t);
        t_snp_tgt[t] = dir_p4_snp_vec;
        if (force_snp_loss || chance(loss_pct)) begin
          force_snp_loss = 0;
          snp_lost[t] = 1;
          t_loss[t] = 1;
          n_loss++;
        end else begin
          automatic int d = 4 + $urandom % 30;
          automatic bit [31:0] keep = chance(10) ? dir_p4_snp_vec : 32'd0;
          if (clean_forced) keep = dhome ? dir_p4_snp_vec : 32'd0;
          if (promise_forced) keep = 32'd0;
          add(d, K_SNP, t, keep, fwd, dhome);
          if (dhome && ((clean_forced && clean_data_lost) || promise_forced || chance(
                  loss_pct
              ))) begin
            snp_dat_lost[t] = 1;
            t_loss[t] = 1;
            n_loss++;
            t_fenced[t] = !clean_forced && !promise_forced && chance(50);
            if (t_fenced[t]) n_fenced++;
          end else if (dhome) add(d + 4 - $urandom % 8, K_DBUF, t);
          if (fwd && t_ack_req[t]) begin
            add(d + 2 + $urandom % 10, K_ACK, t, 32'(t_gen[t]));
            t_ack_sent[t] = 1;
          end
        end
      end
      if (trk_snp_abort_valid) begin
        automatic int t = int'(trk_snp_abort_trk);
        if (!snp_lost[t]) fail($sformatf("snoop abort of tracker %0d without a lost answer", t));
        snp_lost[t] = 0;
        snp_aborted[t] = 1;
        add(2, K_SNP, t, snp_vec[t], 0, 0);
      end

      // Data array and memory
      if (dir_p4_lld_rd_valid) begin
        automatic bit refetch = !dir_p4_lld_rd_dirty && chance(4);
        add(5, K_LRD, int'(dir_p4_lld_rd_trk), 0, refetch);
        if (dir_p4_lld_rd_dst == VH_DST_EGR && !refetch) add(7, K_SENT, int'(dir_p4_lld_rd_trk));
      end
      if (dir_p4_lld_wr_valid) add(4, K_LWR, int'(dir_p4_lld_wr_buf));
      if (dir_p4_mem_rd_valid) begin
        automatic int t = int'(dir_p4_mem_rd_trk);
        if (chance(loss_pct)) begin
          t_loss[t] = 1;
          n_loss++;
          // A lost read to the requester comes back as poisoned data from the buffer
        end else begin
          automatic int d = 8 + $urandom % 25;
          automatic bit rdd = dir_p4_mem_rd_dst == VH_DST_EGR && chance(10);
          if (rdd) add(d - 3, K_RDD, t);
          add(d, K_MRD, t, 0, dir_p4_mem_rd_dst == VH_DST_EGR);
          if (dir_p4_mem_rd_dst == VH_DST_EGR) add(d + 2 + sent_hold, K_SENT, t);
        end
      end
      if (dir_p4_wq_valid && dir_p4_wq_notify && int'(dir_p4_wq_trk) == clean_trk &&
          clean_fence_at == 2)
        fence_nodes[CLEAN_AGENT] = 1'b1;
      if (dir_p4_wq_valid && dir_p4_wq_notify && !clean_write_lost(int'(dir_p4_wq_trk)))
        add(10 + $urandom % 20, K_MWR, int'(dir_p4_wq_trk));
      if (trk_amo_valid) add(3, K_AMO, int'(trk_amo_trk));

      // Completions
      if (trk_cmp_rsp_valid && cmp_trk_rsp_ready) begin
        automatic int t = int'(trk_cmp_rsp_trk);
        t_rsp[t]++;
        if (trk_cmp_rsp_htid != {1'b0, t_gen[t], 6'(t)} &&
            !(trk_cmp_rsp_htid == 9'd0 && t_src[t] < 40 && fence_nodes[t_src[t]]))
          fail("response home ID");
        if (trk_cmp_rsp_tgt != t_src[t]) fail("response target");
        rsp_sent_due = (rsp_sent_due > cycle) ? rsp_sent_due + 1 :
            cycle + 1 + (chain_mode ? 0 : $urandom % 8);
        add(rsp_sent_due - cycle, K_RSENT, t);
        if (trk_cmp_rsp_opc == VH_RSP_COMP && t_ack_req[t] && !t_ack_sent[t]) begin
          add(3 + $urandom % 10, K_ACK, t, 32'(t_gen[t]));
          t_ack_sent[t] = 1;
        end
      end
      if (trk_cmp_hdr_valid) begin
        automatic int t = int'(trk_cmp_hdr_trk);
        if (trk_cmp_hdr_htid != {1'b0, t_gen[t], 6'(t)}) fail("header home ID");
        if (trk_cmp_hdr_resp == VH_ST_UD) t_rd_dirty[t] = 0;
        t_hdr[t] = trk_cmp_hdr_resp;
      end
      if (trk_cmp_dat_valid && cmp_trk_dat_ready) begin
        automatic int t = int'(trk_cmp_dat_trk);
        if ((snp_dat_lost[t] || (t_wrloss[t] && t_opc[t] >= VH_REQ_ATOM_ADD)) &&
            !trk_cmp_dat_poison)
          fail($sformatf("tracker %0d sends CompData without poison after its data was lost", t));
        t_cdat[int'(trk_cmp_dat_trk)]++;
        // The atomic chain measures a step against an unloaded completion path
        add(chain_mode ? 2 : 2 + $urandom % 16, K_SENT, int'(trk_cmp_dat_trk));
      end
      if (trk_dbuf_close_valid) begin
        automatic int t = int'(trk_dbuf_close_trk);
        if (!(t_busy[t] && dat_armed[t] && t_loss[t] && (t_tmo[t] || t_fenced[t]) && !closed[t]))
          fail($sformatf("close of tracker %0d without an armed buffer that lost its data", t));
        closed[t] = 1;
        if (dat_kind[t] == ARM_SNP_LINE) n_close_snp++;
        else n_close_wr++;
        add(2 + $urandom % 6, K_DBUF, t, 0, 1);
      end
      if (trk_mem_detach_valid) begin
        if (!t_loss[trk_mem_detach_trk]) fail("memory detach without a lost read");
      end

      // Events
      if (trk_ev_cnt[VH_EV_TRK_TIMEOUT]) n_tmo_ev++;
      if (trk_ev_cnt[VH_EV_ACK_STRAY]) n_stray_ev++;
      if (trk_ev_valid && trk_ev_class == VH_EV_TRK_TIMEOUT) begin
        automatic int t = int'(trk_ev_info[5:0]);
        t_tmo[t] = 1;
        if (!t_loss[t]) fail($sformatf("timeout of tracker %0d that lost nothing", t));
      end

      // Side passes
      if (trk_sf_p0_gnt) begin
        bia_pending[sf_p0_req_bi] = 1;
        sf_p0_req_valid <= 0;
      end
      if (trk_mem_p0_gnt) begin
        berr_pending[mem_p0_req_slot] = 1;
        mem_p0_req_valid <= 0;
      end
      if (trk_ras_p0_gnt) ras_p0_req_valid <= 0;
      if (gen_on && !sf_p0_req_valid && chance(1)) begin
        automatic int b = $urandom % 8;
        if (!bia_pending[b]) begin
          sf_p0_req_valid <= 1;
          sf_p0_req_bi <= 3'(b);
          sf_p0_req_sla <= line_sla($urandom % LINES);
          n_bia_req++;
        end
      end
      if (gen_on && !mem_p0_req_valid && chance(1)) begin
        automatic int b = $urandom % 32;
        if (!berr_pending[b]) begin
          mem_p0_req_valid <= 1;
          mem_p0_req_slot  <= 5'(b);
          mem_p0_req_sla   <= line_sla($urandom % LINES);
          n_berr_req++;
        end
      end
      if (gen_on && !ras_p0_req_valid && chance(2)) begin
        ras_p0_req_valid <= 1;
        ras_p0_req_set   <= SET_W'($urandom);
      end

      // Due answers, one per port per cycle
      begin
        bit used[K_NUM];
        for (int k = 0; k < K_NUM; k++) used[k] = 0;
        for (int i = 0; i < sched.size(); i++) begin
          automatic ev_t e = sched[i];
          if (e.due > cycle || used[e.kind]) continue;
          used[e.kind] = 1;
          case (e.kind)
            K_SNP: begin
              t_a_fwd[e.idx]   = e.flag;
              t_a_dhome[e.idx] = e.flag2;
              t_a_keep[e.idx]  = e.vec;
              t_a_own_v[e.idx] = chance(20);
              snp_trk_done_valid <= 1;
              snp_trk_done_trk <= 6'(e.idx);
              snp_trk_done_keep_vec <= e.vec;
              snp_trk_done_unanswered <= e.vec;
              snp_trk_done_owner_valid <= t_a_own_v[e.idx];
              snp_trk_done_owner <= 5'($urandom % 8);
              snp_trk_done_owner_dirty <= chance(50);
              snp_trk_done_fwd <= e.flag;
              snp_trk_done_dhome <= e.flag2;
              snp_trk_done_pdirty <= chance(50);
              // A silent owner is never reported as owner, and a forced answer is exact
              if (e.idx == clean_trk && (clean_owner_answers || snp_aborted[e.idx])) begin
                t_a_own_v[e.idx] = clean_owner_answers && e.flag2;
                snp_trk_done_owner_valid <= t_a_own_v[e.idx];
                snp_trk_done_owner <= 5'd4;
                snp_trk_done_owner_dirty <= 1'b0;
                snp_trk_done_pdirty <= e.flag2;
              end
              if (e.idx == promise_trk) begin
                t_a_own_v[e.idx] = 0;
                snp_trk_done_owner_valid <= 1'b0;
                snp_trk_done_owner_dirty <= 1'b0;
                snp_trk_done_pdirty <= 1'b1;
              end
              snp_trk_done_lost <= t_fenced[e.idx];
              // Every snooped core of a timed-out job owes its SnpResp until it comes late
              if (snp_aborted[e.idx]) begin
                snp_aborted[e.idx] = 0;
                owes[e.idx][t_gen[e.idx]] = e.vec;
                snp_trk_owed[e.idx] <= 1'b1;
                add(late_min + $urandom % (late_max - late_min + 1), K_LATE, e.idx,
                    32'(t_gen[e.idx]));
              end
            end
            K_LATE: begin
              owes[e.idx][e.vec[1:0]] = 0;
              snp_trk_owed[e.idx] <= 1'b0;
              late_at[e.idx] = cycle;
              n_late++;
            end
            K_DBUF: begin
              // A closed buffer reports done with the missing chunks poisoned
              if (dat_armed[e.idx]) begin
                automatic bit inv = !e.flag && chance(10);
                dbuf_trk_done_valid <= 1;
                dbuf_trk_done_trk <= 6'(e.idx);
                dbuf_trk_done_inval <= inv;
                dbuf_trk_done_poison <= e.flag;
                if (dat_kind[e.idx] == 2'd1) t_inval[e.idx] = inv;
                dat_armed[e.idx] = 0;
              end
            end
            K_LRD: begin
              lld_trk_rd_done_valid <= 1;
              lld_trk_rd_done_trk <= 6'(e.idx);
              lld_trk_rd_done_refetch <= e.flag;
            end
            K_LWR: begin
              lld_wr_done_valid <= 1;
              lld_wr_done_buf   <= 7'(e.idx);
            end
            K_MRD: begin
              // A streamed read is complete when R has its last beat, a buffer read when the
              // buffer has both
              if (e.flag) begin
                mem_trk_rd_taken_valid <= 1;
                mem_trk_rd_taken_trk   <= 6'(e.idx);
              end else begin
                mem_trk_rd_done_valid <= 1;
                mem_trk_rd_done_trk   <= 6'(e.idx);
              end
            end
            K_MWR: begin
              mem_trk_wr_done_valid <= 1;
              mem_trk_wr_done_trk   <= 6'(e.idx);
              mem_trk_wr_done_err   <= e.idx == clean_trk && clean_write_err;
            end
            K_AMO: begin
              amo_trk_done_valid <= 1;
              amo_trk_done_trk   <= 6'(e.idx);
            end
            K_SENT: begin
              cmp_trk_sent_valid <= 1;
              cmp_trk_sent_trk   <= 6'(e.idx);
              completion_out(e.idx);
              if (t_ack_req[e.idx] && !t_ack_sent[e.idx]) begin
                t_ack_sent[e.idx] = 1;
                if (chance(loss_pct)) begin
                  t_loss[e.idx] = 1;
                  n_loss++;
                end else add(2 + $urandom % 15, K_ACK, e.idx, 32'(t_gen[e.idx]));
              end
            end
            K_ACK: begin
              ing_rsp_valid <= 1;
              ing_rsp_flit <= '0;
              ing_rsp_flit[VH_RSP_OPC_LSB+:4] <= VH_RSP_COMP_ACK;
              ing_rsp_flit[VH_RSP_SRC_LSB+:7] <= e.flag2 ? t_src[e.idx] ^ 7'd1 : t_src[e.idx];
              if (!e.flag && !e.flag2 && t_busy[e.idx] && e.vec[1:0] == t_gen[e.idx])
                t_ack_got[e.idx] = 1;
              ing_rsp_flit[VH_RSP_HTID_LSB+:9] <= e.flag ? {1'b0, t_gen[e.idx] + 2'd1, 6'(e.idx)} :
                  {1'b0, e.vec[1:0], 6'(e.idx)};
            end
            K_RSENT: begin
              cmp_trk_rsp_sent_valid <= 1;
              cmp_trk_rsp_sent_trk   <= 6'(e.idx);
              if (wr_after_dbid_due[e.idx]) begin
                wr_after_dbid_due[e.idx] = 0;
                add(5 + $urandom % 15, K_DBUF, e.idx);
              end
              if (t_opc[e.idx] < VH_REQ_ATOM_ADD) completion_out(e.idx);
            end
            K_RDD: begin
              mem_trk_rd_dirty_valid <= 1;
              mem_trk_rd_dirty_trk   <= 6'(e.idx);
              if (t_hdr[e.idx] == VH_ST_UC) t_rd_dirty[e.idx] = 1;
            end
            default: ;
          endcase
          sched.delete(i);
          i--;
        end
      end

      // Stray CompAck for a tracker with the wrong generation
      if (gen_on && chance(1)) begin
        automatic int t = $urandom % N;
        if (!t_busy[t]) begin
          add(1, K_ACK, t, 0, 1);
          n_stray_inj++;
        end
      end

      // Stray CompAck with a live htid from a node other than the requester
      if (gen_on && chance(1)) begin
        automatic int t = $urandom % N;
        if (t_busy[t] && t_ack_req[t]) begin
          add(1, K_ACK, t, 32'(t_gen[t]), 0, 1);
          n_stray_inj++;
        end
      end

      // Mirror of the lookup pipeline
      p4_op <= p3_op;
      p4_look <= p3_look;
      p4_sst <= sf_p3_state;
      p4_sown <= sf_p3_owner;
      p4_ssh <= sf_p3_sharers;
      p4_sunc <= sf_p3_unconfirmed;
      p4_ld <= llt_p3_dirty;
      p4_wq_match <= mem_p3_wq_match;
      p3_op <= p2_op;
      pin_sf_p3 <= dir_p2_pin_sf;
      pin_llt_p3 <= dir_p2_pin_llt;
      begin
        op_t o;
        o = '{default: 0};
        o.valid = dir_p1_valid;
        o.kind = dir_p1_kind;
        o.sla = dir_p1_sla;
        o.idx = dut.u_p0.p1_idx;
        if (gen_on && dir_p1_kind != VH_OPK_INIT && dir_p1_kind != VH_OPK_SCRUB) begin
          o.sf_replay = chance(2);
          o.llt_replay = chance(2);
          o.bi_hit = chance(dir_p1_kind == VH_OPK_BERR ? 20 : 1);
          o.wq_full = chance(4);
          o.wq_match = chance(10);
          o.lld_busy = chance(4);
          if (o.sf_replay || o.llt_replay || o.bi_hit) n_replay_inj++;
        end
        if (replay_trk >= 0 && replay_armed && int'(o.idx) == replay_trk && cycle < replay_until &&
            dir_p1_kind == VH_OPK_REQ)
          o.sf_replay = 1;
        o.excl_ok = chance(50);
        p2_op <= o;
      end
    end
  end

  // Timeouts of the tracker under traffic
  // A timeout may come no sooner than the window allows after the last answer the tracker
  // took at its ports. Restarts while it waits on nothing outside are not seen here and can
  // only delay it, so the latest end of the window is checked on the timer above.
  int unsigned edges = 0;
  int unsigned answer_edge[N];
  int n_tmo_timed = 0;
  always @(posedge clk) begin
    if (!rst_n) edges = 0;
    else begin
      edges = edges + 1;
      if (dut.ev_tmo) begin
        automatic int t = int'(dut.ev_tmo_idx);
        automatic int unsigned since = edges - 1 - answer_edge[t];
        n_tmo_timed++;
        if (since < (TIMEOUT - 1) * TICK_DIV + 1)
          fail($sformatf("timeout of tracker %0d %0d cycles after its last answer", t, since));
        answer_edge[t] = edges;
      end
      if (arb_trk_alloc_valid) answer_edge[arb_trk_alloc_idx] = edges;
      if (snp_trk_done_valid) answer_edge[snp_trk_done_trk] = edges;
      if (dbuf_trk_done_valid) answer_edge[dbuf_trk_done_trk] = edges;
      if (mem_trk_rd_done_valid) answer_edge[mem_trk_rd_done_trk] = edges;
      if (mem_trk_rd_taken_valid) answer_edge[mem_trk_rd_taken_trk] = edges;
      if (mem_trk_wr_done_valid) answer_edge[mem_trk_wr_done_trk] = edges;
      if (cmp_trk_sent_valid) answer_edge[cmp_trk_sent_trk] = edges;
    end
  end

  // Optional trace of the tracker ports
  bit trace;
  initial trace = $test$plusargs("trace");
  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (arb_trk_alloc_valid)
        $display(
            "%0d alloc %0d opc %0h src %0d sla %h",
            cycle,
            arb_trk_alloc_idx,
            arb_trk_alloc_flit[4:0],
            arb_trk_alloc_flit[11:5],
            arb_trk_alloc_flit[80:44]
        );
      if (dir_p1_valid && dir_p1_kind != VH_OPK_INIT)
        $display("%0d P1 kind %0d idx %0d sla %h", cycle, dir_p1_kind, dut.u_p0.p1_idx, dir_p1_sla);
      if (dir_p4_valid && dir_p4_kind != VH_OPK_INIT)
        $display(
            "%0d P4 sf %0d llt %0d snp %0b lrd %0b lwr %0b wq %0b mrd %0b",
            cycle,
            dir_p4_sf_op,
            dir_p4_llt_op,
            dir_p4_snp_valid,
            dir_p4_lld_rd_valid,
            dir_p4_lld_wr_valid,
            dir_p4_wq_valid,
            dir_p4_mem_rd_valid
        );
      if (trk_cmp_rsp_valid && cmp_trk_rsp_ready)
        $display(
            "%0d rsp opc %0d htid %h tgt %0d",
            cycle,
            trk_cmp_rsp_opc,
            trk_cmp_rsp_htid,
            trk_cmp_rsp_tgt
        );
      if (trk_cmp_hdr_valid)
        $display("%0d hdr trk %0d resp %0d", cycle, trk_cmp_hdr_trk, trk_cmp_hdr_resp);
      if (trk_arb_free_valid) $display("%0d free %0d", cycle, trk_arb_free_idx);
      if (lld_trk_rd_done_valid) $display("%0d lld rd done %0d", cycle, lld_trk_rd_done_trk);
      if (cmp_trk_sent_valid) $display("%0d sent %0d", cycle, cmp_trk_sent_trk);
      if (ing_rsp_valid) $display("%0d ack htid %h", cycle, ing_rsp_flit[34:26]);
      if (trk_ev_valid) $display("%0d event %0d info %h", cycle, trk_ev_class, trk_ev_info);
    end
  end

  // Requests wait here until a tracker is free; the clocked block drives one per cycle
  typedef struct {
    bit        idle;
    bit [4:0]  opc;
    bit [6:0]  src;
    bit [36:0] sla;
    bit [2:0]  size;
    int        want;
  } req_t;
  req_t req_q[$];

  function automatic void alloc_req(input bit [4:0] opc, input bit [6:0] src, input bit [36:0] sla,
                                    input bit [2:0] size, input bit idle = 0, input int want = -1);
    req_t r;
    r.want = want;
    r.idle = idle;
    r.opc  = opc;
    r.src  = src;
    r.sla  = sla;
    r.size = size;
    req_q.push_back(r);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) arb_trk_alloc_valid <= 0;
    else begin
      arb_trk_alloc_valid <= 0;
      if (req_q.size() > 0 && (req_q[0].idle || (req_q[0].want < 0 && free_pool.size() > 0) ||
                               (req_q[0].want >= 0 && req_q[0].want inside {free_pool}))) begin
        automatic req_t r = req_q.pop_front();
        if (!r.idle) begin
          automatic int t;
          if (r.want >= 0) begin
            automatic int at = 0;
            while (free_pool[at] != r.want) at++;
            free_pool.delete(at);
            t = r.want;
          end else t = free_pool.pop_front();
          t_busy[t] = 1;
          t_opc[t] = r.opc;
          t_src[t] = r.src;
          t_sla[t] = r.sla;
          t_ack_req[t] = needs_ack(r.opc);
          t_ack_sent[t] = 0;
          t_ack_got[t] = 0;
          t_loss[t] = 0;
          t_tmo[t] = 0;
          t_rsp[t] = 0;
          t_cdat[t] = 0;
          t_hdr[t] = 0;
          t_rd_dirty[t] = 0;
          t_inval[t] = 0;
          t_wrloss[t] = 0;
          snp_dat_lost[t] = 0;
          t_fenced[t] = 0;
          closed[t] = 0;
          wr_arm_due[t] = r.opc == VH_REQ_WR_NOSNP_FULL || r.opc == VH_REQ_WR_NOSNP_PTL ||
              r.opc >= VH_REQ_ATOM_ADD;
          t_npass[t] = 0;
          t_overtaken[t] = 0;
          t_done[t] = 0;
          t_snooped[t] = 0;
          snp_lost[t] = 0;
          line_q[r.sla].push_back(t);
          arb_trk_alloc_valid <= 1;
          arb_trk_alloc_idx <= 6'(t);
          arb_trk_alloc_flit <= make_flit(
              r.opc,
              r.src,
              r.sla,
              r.size,
              (r.size < 6) ? 6'(($urandom % 64) & ~((1 << r.size) - 1)) : 6'd0
          );
          n_alloc++;
        end
      end
    end
  end

  // Random requests on the shared lines, with side passes mixed in when asked
  task automatic random_requests(input int count, input bit side);
    for (int i = 0; i < count; i++) begin
      bit [4:0] opc;
      bit [6:0] src;
      bit [2:0] size;
      pick_req(opc, src, size);
      alloc_req(opc, src, line_sla($urandom % LINES), size);
      // Nested because a function call under && is made by Verilator even when the left
      // side is false, which would take a draw
      if (side) begin
        if (chance(40)) alloc_req(0, 0, 0, 0, 1);
      end
    end
  endtask

  task automatic drain(input int limit);
    int w = 0;
    while (w < limit) begin
      bit any = 0;
      for (int t = 0; t < N; t++) any |= t_busy[t];
      if (!any && req_q.size() == 0 && dut.ent_live == 64'd0) break;
      @(posedge clk);
      w++;
    end
  endtask

  // The arrays take one pass per set, so a slice that is not done well after that never is
  task automatic wait_init;
    for (int c = 0; !dir_init_done; c++) begin
      if (c > 20 * SETS + 100) begin
        $display("TEST FAILED: initialization not done %0d cycles after reset", c);
        $fatal(1, "tb_trk");
      end
      @(posedge clk);
    end
  endtask

  // Waits open only once the message they answer has left the slice, and nothing counts
  // while the tracker's own Comp, DBID response or CompData waits for link credit. Each
  // hold below lasts several timeouts, and every agent answers at once.
  task automatic held_completions();
    automatic int tmo_before = n_tmo_ev;
    automatic int stray_before = n_stray_ev;
    automatic int hold = 8 * TIMEOUT * TICK_DIV;
    automatic bit [36:0] l;
    automatic int s;

    // Upgrade of the only sharer, its Comp held for RSP credit
    l = line_sla(7);
    s = int'(l[SET_W-1:0]);
    sf_v[s][0] = 1;
    sf_tag[s][0] = l;
    sf_st[s][0] = VH_SF_S;
    sf_own[s][0] = 5'd0;
    sf_sh[s][0] = 32'd1 << 4;
    sf_unc[s][0] = 0;
    rsp_hold_until = cycle + hold;
    alloc_req(VH_REQ_UPGRADE, 7'd4, l, 3'd6);
    drain(20000);

    // I/O write whose agent sends WrData once its held CompDBIDResp has arrived
    wr_after_dbid  = 1;
    rsp_hold_until = cycle + hold;
    alloc_req(VH_REQ_WR_NOSNP_FULL, 7'd33, line_sla(8), 3'd6);
    drain(20000);
    wr_after_dbid = 0;

    // ReadShared miss streamed from memory, its CompData held for DAT credit
    sent_hold = hold;
    alloc_req(VH_REQ_RD_SHARED, 7'd5, line_sla(9), 3'd6);
    drain(20000);
    sent_hold = 0;

    // ReadUnique that snoops a sharer and then waits long in P0 for its commit pass
    l = line_sla(10);
    s = int'(l[SET_W-1:0]);
    sf_v[s][1] = 1;
    sf_tag[s][1] = l;
    sf_st[s][1] = VH_SF_S;
    sf_own[s][1] = 5'd0;
    sf_sh[s][1] = 32'd1 << 2;
    sf_unc[s][1] = 0;
    replay_trk = free_pool[0];
    replay_armed = 0;
    alloc_req(VH_REQ_RD_UNIQUE, 7'd6, l, 3'd6, 0, replay_trk);
    drain(20000);
    if (!replay_armed) fail("ReadUnique of a shared line sent no snoop");
    replay_trk = -1;

    if (n_tmo_ev != tmo_before)
      fail($sformatf(
           "%0d timeouts while only the slice's own messages waited", n_tmo_ev - tmo_before));
    if (n_stray_ev != stray_before)
      fail($sformatf("%0d stray CompAcks after held completions", n_stray_ev - stray_before));
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int t = 0; t < N; t++) free_pool.push_back(t);
    repeat (3) @(posedge clk);
    rst_n = 1;
    wait_init();
    repeat (2) @(posedge clk);

    // Timeout count on its own timer, 0 acting as 1 in both fields
    @(negedge clk);
    count_check(4, 3);
    count_check(3, 2);
    count_check(1, 2);
    count_check(5, 1);
    count_check(0, 0);
    count_check(2, 15);
    count_check(TICK_DIV, TIMEOUT);
    $display("timeout count: %0d trials", count_trials);

    // Error completions of fenced passes carry htid 0. A DBID response that a fenced pass
    // finds still pending is no error completion, a response decided at a later pass is one,
    // and a new request clears the mark.
    send_htid_case(5, 1, 1, 1, 1, 9'h000, 9'h000);
    send_htid_case(6, 1, 0, 1, 1, 9'h046, 9'h046);
    send_htid_case(7, 1, 1, 0, 0, 9'h000, 9'h047);
    send_htid_case(7, 0, 0, 1, 0, 9'h000, 9'h000);
    send_htid_case(5, 1, 0, 1, 1, 9'h045, 9'h045);
    send_htid_case(0, 1, 1, 1, 1, 9'h000, 9'h000);

    // Unloaded read that hits the LLC: pass issue the cycle after allocation
    llc_v[1][0]   = 1;
    llc_tag[1][0] = line_sla(1);
    llc_d[1][0]   = 0;
    alloc_req(VH_REQ_RD_SHARED, 7'd3, line_sla(1), 3'd6);
    drain(500);
    if (lat_first != 1) fail($sformatf("bypass took %0d cycles from allocation to P1", lat_first));
    directed = 0;

    // Atomic chain on one LLC line without sharers
    chain_mode = 1;
    chain_line = line_sla(5);
    llc_v[1][1] = 1;
    llc_tag[1][1] = line_sla(5);
    for (int i = 0; i < 16; i++) alloc_req(5'(VH_REQ_ATOM_ADD + i % 7), 7'(i), line_sla(5), 3'd3);
    drain(5000);
    chain_mode = 0;
    $display("atomic chain: %0d steps, longest step %0d cycles", chain_steps, max_step);
    if (chain_steps != 16) fail($sformatf("atomic chain took %0d steps of 16", chain_steps));

    // A ReadUnique whose snoop of sharer 2 times out, then four reuses of its tracker that
    // snoop core 2 again. The tracker must stay out of use until the late SnpResp has come,
    // and the fourth reuse carries the timed-out HTID again.
    late_min  = 3000;
    late_max  = 3000;
    reuse_trk = free_pool[0];
    for (int k = 0; k < 5; k++) begin
      automatic bit [36:0] l = line_sla(6);
      automatic int s = int'(l[SET_W-1:0]);
      sf_v[s][0] = 1;
      sf_tag[s][0] = l;
      sf_st[s][0] = VH_SF_S;
      sf_own[s][0] = 5'd0;
      sf_sh[s][0] = 32'd1 << 2;
      force_snp_loss = k == 0;
      alloc_req(VH_REQ_RD_UNIQUE, 7'(3 + k), l, 3'd6, 0, reuse_trk);
      drain(20000);
    end
    if (!(late_at[reuse_trk] != 0 && reuse_back_at > late_at[reuse_trk]))
      fail($sformatf(
           "tracker %0d given back at %0d, its silent core answered at %0d",
           reuse_trk,
           reuse_back_at,
           late_at[reuse_trk]
           ));
    if (reuse_snoops.size() != 5)
      fail($sformatf("%0d snoops of the reused tracker, expected 5", reuse_snoops.size()));
    else if (reuse_snoops[4] != reuse_snoops[0] || reuse_snoops[0][31:0] != 32'd1 << 2)
      fail($sformatf(
           "reused tracker snooped %h first and %h last, expected core 2 twice with one HTID",
           reuse_snoops[0],
           reuse_snoops[4]
           ));
    $display("tracker %0d reused after its silent core answered, snoops %p", reuse_trk,
             reuse_snoops);
    reuse_trk = -1;
    late_min  = 1;
    late_max  = 600;

    // CleanShared of a dirty LLC line with no owner, whose B the timeout waits for in vain
    begin
      automatic bit [36:0] l = line_sla(7);
      automatic int s = int'(l[SET_W-1:0]);
      automatic int writes, comps;
      automatic bit [1:0] err;
      llc_v[s][0]   = 1;
      llc_tag[s][0] = l;
      llc_d[s][0]   = 1;
      clean_case(l, 1, 0, writes, comps, err);
      if (comps != 1 || err != VH_ERR_DERR)
        fail($sformatf(
             "CleanShared of a dirty LLC line, write timed out: %0d Comps, err %0d", comps, err));
    end

    // CleanShared whose owner never answers: its line goes to memory with every chunk poisoned
    // and the Comp follows the write with DERR
    begin
      automatic bit [36:0] l = line_sla(8);
      automatic int s = int'(l[SET_W-1:0]);
      automatic int writes, comps;
      automatic bit [1:0] err;
      sf_v[s][0]   = 1;
      sf_tag[s][0] = l;
      sf_st[s][0]  = VH_SF_U;
      sf_own[s][0] = 5'd4;
      sf_sh[s][0]  = 32'd1 << 4;
      clean_case(l, 0, 1, writes, comps, err);
      if (writes != 1 || comps != 1 || err != VH_ERR_DERR)
        fail($sformatf(
             "CleanShared with a silent owner: %0d writes, %0d Comps, err %0d", writes, comps, err
             ));
      if (!(sf_v[s][0] && sf_st[s][0] == VH_SF_U && sf_own[s][0] == 5'd4))
        fail("CleanShared with a silent owner changed the SF entry");
      // The random checks below do not follow the unconfirmed mark that the silent owner left
      sf_v[s][0]   = 0;
      sf_unc[s][0] = 0;
    end

    // Writebacks that time out. Core 4 is listed beside owner 5 after answering its snoop
    // with wbpend, so the lost line must not go into the LLC. The owner's own lost dirty
    // line is written poisoned, and a lost clean writeback leaves memory's copy.
    writeback_lost("WriteBackDirty beside owner 5", 9, VH_REQ_WB_DIRTY, VH_SF_U, 5'd5, 0, 0);
    writeback_lost("WriteBackDirty beside owner 5, LLC hit", 9, VH_REQ_WB_DIRTY, VH_SF_U, 5'd5, 1,
                   0);
    writeback_lost("WriteBackDirty of a sharer, no owner", 9, VH_REQ_WB_DIRTY, VH_SF_S, 5'd4, 0, 0);
    writeback_lost("WriteBackDirty of owner 4", 9, VH_REQ_WB_DIRTY, VH_SF_O, 5'd4, 0, 1);
    writeback_lost("WriteBackClean of owner 4", 9, VH_REQ_WB_CLEAN, VH_SF_U, 5'd4, 0, 0);
    writeback_lost("WriteBackClean beside owner 5", 9, VH_REQ_WB_CLEAN, VH_SF_U, 5'd5, 0, 0);

    held_completions();

    // Random traffic with losses, replays and side passes
    gen_on   = 1;
    loss_pct = 2;
    random_requests(3000, 1);
    while (req_q.size() > 0) @(posedge clk);
    gen_on = 0;
    drain(40000);
    if (n_alloc != n_free) fail($sformatf("%0d allocations, %0d frees", n_alloc, n_free));
    if (n_stray_ev != n_stray_inj)
      fail($sformatf("%0d stray acks injected, %0d logged", n_stray_inj, n_stray_ev));

    // Reset in the middle of traffic, then traffic again
    gen_on = 1;
    random_requests(300, 0);
    repeat (150) @(posedge clk);
    gen_on = 0;
    #1 rst_n = 0;
    model_reset();
    repeat (4) @(posedge clk);
    if (dir_init_done || trk_arb_free_valid || trk_cmp_rsp_valid || trk_cmp_dat_valid ||
        dir_p4_valid || trk_dbuf_arm_valid || dut.ent_live != 64'd0)
      fail("outputs active in reset");
    #1 rst_n = 1;
    for (int c = 0; !dir_init_done; c++) begin
      if (c > 20 * SETS + 100) begin
        $display("TEST FAILED: initialization not done %0d cycles after reset", c);
        $fatal(1, "tb_trk");
      end
      @(posedge clk);
      if (trk_arb_free_valid || trk_cmp_rsp_valid || (dir_p1_valid && dir_p1_kind != VH_OPK_INIT))
        fail("activity before the arrays are initialized");
    end
    n_alloc = 0;
    n_free = 0;
    n_stray_inj = 0;
    n_stray_ev = 0;
    n_bia_req = 0;
    n_bia_done = 0;
    n_berr_req = 0;
    n_berr_done = 0;
    n_berr_drop = 0;
    gen_on = 1;
    random_requests(500, 0);
    while (req_q.size() > 0) @(posedge clk);
    gen_on = 0;
    drain(40000);

    // Upgrades from listed cores of an unconfirmed line. Core 4 is listed beside owner core 0
    // and gets the line through SnpUniqueFwd, then core 4 as the owner snoops itself. They
    // run last so that the random sections keep their draws.
    random_upgrades = n_unconfirmed_upgrade;
    for (int k = 0; k < 2; k++) begin
      automatic bit [36:0] l = line_sla(7);
      automatic int s = int'(l[SET_W-1:0]);
      for (int w = 0; w < WAYS; w++) if (sf_tag[s][w] == l) sf_v[s][w] = 0;
      sf_v[s][0]   = 1;
      sf_tag[s][0] = l;
      sf_st[s][0]  = (k == 0) ? VH_SF_U : VH_SF_O;
      sf_own[s][0] = (k == 0) ? 5'd0 : 5'd4;
      sf_sh[s][0]  = (32'd1 << 0) | (32'd1 << 4);
      sf_unc[s][0] = 1;
      alloc_req(VH_REQ_UPGRADE, 7'd4, l, 3'd6);
      drain(20000);
    end
    if (n_unconfirmed_upgrade - random_upgrades != 2)
      fail($sformatf(
           "%0d upgrades on unconfirmed lines, expected 2", n_unconfirmed_upgrade - random_upgrades
           ));

    // Failed writes of CleanShared, on lines that the random sections never use, also when
    // the requester is fenced. Nothing else is lost meanwhile, so every answer comes.
    loss_pct = 0;
    clean_failed_write("silent owner, B error", LINES, 1, 1, 0, 1);
    clean_failed_write("silent owner, B timeout", LINES + 1, 1, 0, 0, 1);
    clean_failed_write("owner recalled, B error", LINES + 2, 0, 1, 0, 2);
    clean_failed_write("fenced at snoop, B error", LINES + 3, 0, 1, 1, 2);
    clean_failed_write("fenced at write, B error", LINES + 4, 0, 1, 2, 2);
    clean_failed_write("fenced at snoop, silent owner", LINES + 5, 1, 1, 1, 1);
    clean_llc_owner("owner without data beside a dirty LLC copy", LINES + 6, 1);
    clean_llc_owner("owner data beside a dirty LLC copy", LINES + 7, 0);
    clean_owner_data_lost("owner data lost, B error", LINES + 8);

    // Dirty data promised home by an owner that then loses it
    promised_data_lost("ReadShared, owner data lost", LINES + 9, VH_REQ_RD_SHARED, VH_SF_U,
                       32'd1 << 4, 0, 32'd1 << 2);
    promised_data_lost("ReadShared, owner data lost beside sharer 5, LLC hit", LINES + 10,
                       VH_REQ_RD_SHARED, VH_SF_O, (32'd1 << 4) | (32'd1 << 5), 1,
                       (32'd1 << 2) | (32'd1 << 5));
    promised_data_lost("ExclLoad, owner data lost", LINES + 11, VH_REQ_EXCL_LOAD, VH_SF_U,
                       32'd1 << 4, 0, 32'd1 << 2);
    promised_data_lost("atomic, owner data lost", LINES + 9, VH_REQ_ATOM_ADD, VH_SF_U, 32'd1 << 4,
                       1, 32'd0);

    // Final checks, once the held trackers are back
    for (int c = 0; c < 2000 && free_pool.size() != N; c++) @(posedge clk);
    if (free_pool.size() != N || snp_trk_owed != 0)
      fail($sformatf("%0d trackers back after the drain, owed %h", free_pool.size(), snp_trk_owed));
    for (int t = 0; t < N; t++) begin
      if (t_busy[t]) fail($sformatf("tracker %0d never freed (op %0h)", t, t_opc[t]));
    end
    if (dut.ent_live != 64'd0) fail("live trackers after drain");
    if (n_alloc != n_free) fail($sformatf("%0d allocations, %0d frees", n_alloc, n_free));
    if (n_stray_ev != n_stray_inj)
      fail($sformatf("%0d stray acks injected, %0d logged", n_stray_inj, n_stray_ev));
    if (n_bia_done != n_bia_req) fail($sformatf("BI passes %0d of %0d", n_bia_done, n_bia_req));
    if (n_berr_done != n_berr_req)
      fail($sformatf("restore passes %0d of %0d", n_berr_done, n_berr_req));
    if (n_tmo_ev == 0) fail("no timeout seen");
    if (n_late == 0) fail("no late SnpResp of a timed-out snoop");
    if (n_tmo_timed == 0) fail("no timeout timed against the last answer");
    if (count_trials == 0) fail("no trial of the timeout count");
    if (n_close_wr == 0 || n_close_snp == 0) fail("no close of WrData and of SnpData seen");
    if (n_victim_wb == 0) fail("no dirty victim seen");
    $display("allocs %0d passes %0d pin checks %0d losses %0d timeouts %0d strays %0d replays %0d",
             n_alloc, n_pass, n_pin_checks, n_loss, n_tmo_ev, n_stray_ev, n_replay_inj);
    $display("victim writes %0d, back-invalidation passes %0d, restore passes %0d (%0d dropped)",
             n_victim_wb, n_bia_done, n_berr_done, n_berr_drop);
    $display("closes of WrData %0d, of SnpData %0d, fenced owners %0d", n_close_wr, n_close_snp,
             n_fenced);
    $display("upgrades of listed cores on unconfirmed lines %0d", n_unconfirmed_upgrade);
    if (n_fenced == 0) fail("no fenced owner seen");
    if (n_bia_req == 0 || n_berr_req == 0) fail("no side passes requested");
    if (n_berr_bi_wait == 0) fail("no restore pass met its line in the back-invalidation buffer");
    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "tb_trk");
    end
    $finish;
  end

  initial begin
    #20000000;
    $display("TEST FAILED: watchdog");
    $fatal(1, "tb_trk watchdog");
  end

endmodule
