// Directory pipeline P3 and P4 of the tracker.
// The tracker view of the op in P2 is registered into P3, where the decision table turns it
// and the SF and LLC lookups into a replay or the commands of the pass. The commands are
// registered here as the P4 outputs to the SF, LLC, snoop engine, data array, memory
// interface and monitors, together with the performance pulses and the event log.
`include "vh_widths.vh"

module vh_dir_stage #(
    parameter SET_W = 10
) (
    input wire clk,
    input wire rst_n,

    input wire [`VH_SLICE_W-1:0] strap_slice_idx,

    // op in P3
    input wire                 p3_valid,
    input wire [`VH_OPK_W-1:0] p3_kind,
    input wire [`VH_TRK_W-1:0] p3_idx,
    input wire [`VH_SLA_W-1:0] p3_sla,

    // tracker view for the op in P2
    input wire [`VH_REQ_OPC_W-1:0] ent_p2_opcode,
    input wire [`VH_NODE_W-1:0] ent_p2_source,
    input wire [`VH_TXN_W-1:0] ent_p2_txnid,
    input wire [`VH_PA_W-1:0] ent_p2_address,
    input wire [`VH_GEN_W-1:0] ent_p2_generation,
    input wire [`VH_STEP_W-1:0] ent_p2_step,
    input wire ent_p2_mark_forward,
    input wire ent_p2_mark_read_unique,
    input wire [`VH_CORE_W-1:0] ent_p2_snoop_target,
    input wire [`VH_CORE_N-1:0] ent_p2_keep_sharers,
    input wire ent_p2_owner_valid,
    input wire [`VH_CORE_W-1:0] ent_p2_owner,
    input wire ent_p2_owner_dirty,
    input wire ent_p2_forwarded,
    input wire ent_p2_data_home,
    input wire ent_p2_passed_dirty,
    input wire ent_p2_data_invalid,
    input wire ent_p2_data_missing,
    input wire ent_p2_snoop_lost,
    input wire ent_p2_read_buffer,
    input wire ent_p2_atomic_wrote,
    input wire [`VH_RESP_W-1:0] ent_p2_header_state,
    input wire [`VH_ERR_W-1:0] ent_p2_header_error,
    input wire ent_p2_fenced,

    // lookups in P3
    input wire sf_p3_hit,
    input wire [`VH_WAY_W-1:0] sf_p3_way,
    input wire [`VH_SF_STATE_W-1:0] sf_p3_state,
    input wire [`VH_CORE_W-1:0] sf_p3_owner,
    input wire [`VH_CORE_N-1:0] sf_p3_sharers,
    input wire sf_p3_unconfirmed,
    input wire sf_p3_alloc_ok,
    input wire sf_p3_victim_valid,
    input wire sf_p3_bi_hit,
    input wire sf_p3_bi_full,
    input wire sf_p3_replay,
    input wire llt_p3_hit,
    input wire [`VH_WAY_W-1:0] llt_p3_way,
    input wire llt_p3_dirty,
    input wire llt_p3_alloc_ok,
    input wire llt_p3_victim_valid,
    input wire llt_p3_victim_dirty,
    input wire [`VH_SLA_W-1:0] llt_p3_victim_sla,
    input wire llt_p3_replay,
    input wire excl_p3_ok,
    input wire mem_p3_wq_full,
    input wire mem_p3_wq_match,
    input wire lld_p3_busy,
    input wire trk_p3_restore_wait,
    input wire [`VH_CORE_N-1:0] snp_wbpend_nz,

    // events of the entries
    input wire                  ev_tmo,
    input wire [ `VH_TRK_W-1:0] ev_tmo_idx,
    input wire [  `VH_PA_W-1:0] ev_tmo_addr,
    input wire [`VH_NODE_W-1:0] ev_tmo_node,
    input wire                  ev_ack_stray,
    input wire [`VH_NODE_W-1:0] ev_ack_node,
    input wire [`VH_HTID_W-1:0] ev_ack_htid,

    // decision for the entries
    output wire dec_p3_replay,
    output wire dec_p3_park,
    output wire dec_p3_header_valid,
    output wire [`VH_RESP_W-1:0] dec_p3_header_state,
    output wire [`VH_ERR_W-1:0] dec_p3_header_error,
    output wire dec_p3_arm_snoop,
    output wire dec_p3_arm_write,
    output wire [`VH_NODE_W-1:0] dec_p3_arm_node,
    output wire [`VH_STEP_W-1:0] dec_p3_step,
    output wire dec_p3_pass,
    output wire dec_p3_wait_snoop,
    output wire dec_p3_wait_read,
    output wire dec_p3_read_memory,
    output wire dec_p3_read_buffer,
    output wire dec_p3_wait_write,
    output wire dec_p3_write_memory,
    output wire dec_p3_wait_ack,
    output wire dec_p3_wait_sent,
    output wire dec_p3_atomic,
    output wire dec_p3_comp_data,
    output wire dec_p3_comp_data_source,
    output wire dec_p3_comp_data_poison,
    output wire dec_p3_response,
    output wire dec_p3_response_end,
    output wire [`VH_RSP_OPC_W-1:0] dec_p3_response_opcode,
    output wire [`VH_RESP_W-1:0] dec_p3_response_state,
    output wire [`VH_ERR_W-1:0] dec_p3_response_error,
    output wire dec_p3_mark_forward,
    output wire dec_p3_mark_read_unique,
    output wire [`VH_CORE_W-1:0] dec_p3_snoop_target,
    output wire [`VH_PIN_OP_W-1:0] dec_p3_pin_sf,
    output wire [`VH_PIN_OP_W-1:0] dec_p3_pin_llt,
    output wire dec_p3_fenced,

    // P4 commands
    output reg dir_p4_valid,
    output reg [`VH_OPK_W-1:0] dir_p4_kind,
    output reg [`VH_SLA_W-1:0] dir_p4_sla,
    output reg [`VH_BI_W-1:0] dir_p4_bi,
    output reg [`VH_AOP_W-1:0] dir_p4_sf_op,
    output reg [`VH_SF_STATE_W-1:0] dir_p4_sf_state,
    output reg [`VH_CORE_W-1:0] dir_p4_sf_owner,
    output reg [`VH_CORE_N-1:0] dir_p4_sf_sharers,
    output reg dir_p4_sf_unconfirmed,
    output reg [`VH_AOP_W-1:0] dir_p4_llt_op,
    output reg dir_p4_llt_dirty,
    output reg dir_p4_snp_valid,
    output reg [`VH_HTID_W-1:0] dir_p4_snp_htid,
    output reg [`VH_SNP_OPC_W-1:0] dir_p4_snp_opc,
    output reg [`VH_LINE_W-1:0] dir_p4_snp_line,
    output reg [`VH_CORE_N-1:0] dir_p4_snp_vec,
    output reg [`VH_NODE_W-1:0] dir_p4_snp_fwd_node,
    output reg [`VH_TXN_W-1:0] dir_p4_snp_fwd_txnid,
    output reg dir_p4_snp_owner_valid,
    output reg [`VH_CORE_W-1:0] dir_p4_snp_owner,
    output reg dir_p4_lld_rd_valid,
    output reg [SET_W-1:0] dir_p4_lld_rd_set,
    output reg [`VH_WAY_W-1:0] dir_p4_lld_rd_way,
    output reg [`VH_TRK_W-1:0] dir_p4_lld_rd_trk,
    output reg [`VH_DST_W-1:0] dir_p4_lld_rd_dst,
    output reg dir_p4_lld_rd_dirty,
    output reg dir_p4_lld_wr_valid,
    output reg [SET_W-1:0] dir_p4_lld_wr_set,
    output reg [`VH_WAY_W-1:0] dir_p4_lld_wr_way,
    output reg [`VH_BUF_W-1:0] dir_p4_lld_wr_buf,
    output reg dir_p4_lld_wr_wq,
    output reg dir_p4_poison_valid,
    output reg [`VH_TRK_W-1:0] dir_p4_poison_trk,
    output reg dir_p4_wq_valid,
    output reg [`VH_LINE_W-1:0] dir_p4_wq_line,
    output reg dir_p4_wq_src_llc,
    output reg [SET_W-1:0] dir_p4_wq_set,
    output reg [`VH_WAY_W-1:0] dir_p4_wq_way,
    output reg [`VH_BUF_W-1:0] dir_p4_wq_buf,
    output reg dir_p4_wq_notify,
    output reg [`VH_TRK_W-1:0] dir_p4_wq_trk,
    output reg dir_p4_mem_rd_valid,
    output reg [`VH_LINE_W-1:0] dir_p4_mem_rd_line,
    output reg [`VH_TRK_W-1:0] dir_p4_mem_rd_trk,
    output reg [`VH_DST_W-1:0] dir_p4_mem_rd_dst,
    output reg dir_p4_restore_drop_valid,
    output reg [`VH_WQ_SLOT_W-1:0] dir_p4_restore_drop_slot,
    output reg dir_p4_excl_set_valid,
    output reg [`VH_RQ_W-1:0] dir_p4_excl_set_rq,
    output reg dir_p4_excl_clr_valid,
    output reg dir_p4_wbpend_dec_valid,
    output reg [`VH_CORE_W-1:0] dir_p4_wbpend_dec_node,

    // events and counters
    output reg trk_ev_valid,
    output reg [`VH_EV_W-1:0] trk_ev_class,
    output reg [`VH_PA_W-1:0] trk_ev_addr,
    output reg [`VH_NODE_W-1:0] trk_ev_node,
    output reg [`VH_EV_INFO_W-1:0] trk_ev_info,
    output reg [`VH_EV_N-1:0] trk_ev_cnt,
    output reg trk_perf_llc_hit,
    output reg trk_perf_llc_miss
);

  // The shared include files define names for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  `include "vh_flit.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Tracker view registered into P3
  reg [`VH_REQ_OPC_W-1:0] ent_p3_opcode;
  reg [   `VH_NODE_W-1:0] ent_p3_source;
  reg [    `VH_TXN_W-1:0] ent_p3_txnid;
  reg [     `VH_PA_W-1:0] ent_p3_address;
  reg [    `VH_GEN_W-1:0] ent_p3_generation;
  reg [   `VH_STEP_W-1:0] ent_p3_step;
  reg                     ent_p3_mark_forward;
  reg                     ent_p3_mark_read_unique;
  reg [   `VH_CORE_W-1:0] ent_p3_snoop_target;
  reg [   `VH_CORE_N-1:0] ent_p3_keep_sharers;
  reg                     ent_p3_owner_valid;
  reg [   `VH_CORE_W-1:0] ent_p3_owner;
  reg                     ent_p3_owner_dirty;
  reg                     ent_p3_forwarded;
  reg                     ent_p3_data_home;
  reg                     ent_p3_passed_dirty;
  reg                     ent_p3_data_invalid;
  reg                     ent_p3_data_missing;
  reg                     ent_p3_snoop_lost;
  reg                     ent_p3_read_buffer;
  reg                     ent_p3_atomic_wrote;
  reg [   `VH_RESP_W-1:0] ent_p3_header_state;
  reg [    `VH_ERR_W-1:0] ent_p3_header_error;
  reg                     ent_p3_fenced;

  always @(posedge clk) begin
    ent_p3_opcode <= ent_p2_opcode;
    ent_p3_source <= ent_p2_source;
    ent_p3_txnid <= ent_p2_txnid;
    ent_p3_address <= ent_p2_address;
    ent_p3_generation <= ent_p2_generation;
    ent_p3_step <= ent_p2_step;
    ent_p3_mark_forward <= ent_p2_mark_forward;
    ent_p3_mark_read_unique <= ent_p2_mark_read_unique;
    ent_p3_snoop_target <= ent_p2_snoop_target;
    ent_p3_keep_sharers <= ent_p2_keep_sharers;
    ent_p3_owner_valid <= ent_p2_owner_valid;
    ent_p3_owner <= ent_p2_owner;
    ent_p3_owner_dirty <= ent_p2_owner_dirty;
    ent_p3_forwarded <= ent_p2_forwarded;
    ent_p3_data_home <= ent_p2_data_home;
    ent_p3_passed_dirty <= ent_p2_passed_dirty;
    ent_p3_data_invalid <= ent_p2_data_invalid;
    ent_p3_data_missing <= ent_p2_data_missing;
    ent_p3_snoop_lost <= ent_p2_snoop_lost;
    ent_p3_read_buffer <= ent_p2_read_buffer;
    ent_p3_atomic_wrote <= ent_p2_atomic_wrote;
    ent_p3_header_state <= ent_p2_header_state;
    ent_p3_header_error <= ent_p2_header_error;
  end

  // The requester's fence bit is looked up in P2 to keep the node decode out of P3
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ent_p3_fenced <= 1'b0;
    else ent_p3_fenced <= ent_p2_fenced;
  end

  // Decision
  wire                      dec_p3_write;
  wire [     `VH_AOP_W-1:0] dec_p3_sf_op;
  wire [`VH_SF_STATE_W-1:0] dec_p3_sf_state;
  wire [    `VH_CORE_W-1:0] dec_p3_sf_owner;
  wire [    `VH_CORE_N-1:0] dec_p3_sf_sharers;
  wire                      dec_p3_sf_unconfirmed;
  wire [     `VH_AOP_W-1:0] dec_p3_llt_op;
  wire                      dec_p3_llt_dirty;
  wire                      dec_p3_snoop_valid;
  wire [ `VH_SNP_OPC_W-1:0] dec_p3_snoop_opcode;
  wire [    `VH_CORE_N-1:0] dec_p3_snoop_vector;
  wire                      dec_p3_llc_read_valid;
  wire [     `VH_DST_W-1:0] dec_p3_llc_read_destination;
  wire                      dec_p3_llc_write_valid;
  wire [     `VH_BUF_W-1:0] dec_p3_llc_write_buffer;
  wire                      dec_p3_llc_write_queue;
  wire                      dec_p3_write_queue_valid;
  wire [    `VH_LINE_W-1:0] dec_p3_write_queue_line;
  wire                      dec_p3_write_queue_from_llc;
  wire [     `VH_BUF_W-1:0] dec_p3_write_queue_buffer;
  wire                      dec_p3_write_queue_notify;
  wire                      dec_p3_memory_read_valid;
  wire [     `VH_DST_W-1:0] dec_p3_memory_read_destination;
  wire                      dec_p3_excl_set;
  wire                      dec_p3_excl_clear;
  wire                      dec_p3_writeback_pending_decrement;
  wire                      dec_p3_event_unlisted;
  wire                      dec_p3_perf_hit;
  wire                      dec_p3_perf_miss;
  wire                      dec_p3_restore_drop;
  wire                      dec_p3_buffer_poison;

  vh_dir_dec u_dec (
      .op_valid(p3_valid),
      .op_kind(p3_kind),
      .op_idx(p3_idx),
      .op_sla(p3_sla),
      .strap_slice_idx(strap_slice_idx),
      .ent_p3_opcode(ent_p3_opcode),
      .ent_p3_source(ent_p3_source),
      .ent_p3_address(ent_p3_address),
      .ent_p3_step(ent_p3_step),
      .ent_p3_mark_forward(ent_p3_mark_forward),
      .ent_p3_mark_read_unique(ent_p3_mark_read_unique),
      .ent_p3_snoop_target(ent_p3_snoop_target),
      .ent_p3_keep_sharers(ent_p3_keep_sharers),
      .ent_p3_owner_valid(ent_p3_owner_valid),
      .ent_p3_owner(ent_p3_owner),
      .ent_p3_owner_dirty(ent_p3_owner_dirty),
      .ent_p3_forwarded(ent_p3_forwarded),
      .ent_p3_data_home(ent_p3_data_home),
      .ent_p3_passed_dirty(ent_p3_passed_dirty),
      .ent_p3_data_invalid(ent_p3_data_invalid),
      .ent_p3_data_missing(ent_p3_data_missing),
      .ent_p3_snoop_lost(ent_p3_snoop_lost),
      .ent_p3_read_buffer(ent_p3_read_buffer),
      .ent_p3_atomic_wrote(ent_p3_atomic_wrote),
      .ent_p3_header_state(ent_p3_header_state),
      .ent_p3_header_error(ent_p3_header_error),
      .ent_p3_fenced(ent_p3_fenced),
      .sf_p3_hit(sf_p3_hit),
      .sf_p3_way(sf_p3_way),
      .sf_p3_state(sf_p3_state),
      .sf_p3_owner(sf_p3_owner),
      .sf_p3_sharers(sf_p3_sharers),
      .sf_p3_unconfirmed(sf_p3_unconfirmed),
      .sf_p3_alloc_ok(sf_p3_alloc_ok),
      .sf_p3_victim_valid(sf_p3_victim_valid),
      .sf_p3_bi_hit(sf_p3_bi_hit),
      .sf_p3_bi_full(sf_p3_bi_full),
      .sf_p3_replay(sf_p3_replay),
      .llt_p3_hit(llt_p3_hit),
      .llt_p3_dirty(llt_p3_dirty),
      .llt_p3_alloc_ok(llt_p3_alloc_ok),
      .llt_p3_victim_valid(llt_p3_victim_valid),
      .llt_p3_victim_dirty(llt_p3_victim_dirty),
      .llt_p3_victim_sla(llt_p3_victim_sla),
      .llt_p3_replay(llt_p3_replay),
      .excl_p3_ok(excl_p3_ok),
      .mem_p3_wq_full(mem_p3_wq_full),
      .mem_p3_wq_match(mem_p3_wq_match),
      .lld_p3_busy(lld_p3_busy),
      .trk_p3_restore_wait(trk_p3_restore_wait),
      .snp_wbpend_nz(snp_wbpend_nz),
      .dec_p3_replay(dec_p3_replay),
      .dec_p3_park(dec_p3_park),
      .dec_p3_write(dec_p3_write),
      .dec_p3_sf_op(dec_p3_sf_op),
      .dec_p3_sf_state(dec_p3_sf_state),
      .dec_p3_sf_owner(dec_p3_sf_owner),
      .dec_p3_sf_sharers(dec_p3_sf_sharers),
      .dec_p3_sf_unconfirmed(dec_p3_sf_unconfirmed),
      .dec_p3_llt_op(dec_p3_llt_op),
      .dec_p3_llt_dirty(dec_p3_llt_dirty),
      .dec_p3_snoop_valid(dec_p3_snoop_valid),
      .dec_p3_snoop_opcode(dec_p3_snoop_opcode),
      .dec_p3_snoop_vector(dec_p3_snoop_vector),
      .dec_p3_llc_read_valid(dec_p3_llc_read_valid),
      .dec_p3_llc_read_destination(dec_p3_llc_read_destination),
      .dec_p3_llc_write_valid(dec_p3_llc_write_valid),
      .dec_p3_llc_write_buffer(dec_p3_llc_write_buffer),
      .dec_p3_llc_write_queue(dec_p3_llc_write_queue),
      .dec_p3_write_queue_valid(dec_p3_write_queue_valid),
      .dec_p3_write_queue_line(dec_p3_write_queue_line),
      .dec_p3_write_queue_from_llc(dec_p3_write_queue_from_llc),
      .dec_p3_write_queue_buffer(dec_p3_write_queue_buffer),
      .dec_p3_write_queue_notify(dec_p3_write_queue_notify),
      .dec_p3_memory_read_valid(dec_p3_memory_read_valid),
      .dec_p3_memory_read_destination(dec_p3_memory_read_destination),
      .dec_p3_excl_set(dec_p3_excl_set),
      .dec_p3_excl_clear(dec_p3_excl_clear),
      .dec_p3_writeback_pending_decrement(dec_p3_writeback_pending_decrement),
      .dec_p3_header_valid(dec_p3_header_valid),
      .dec_p3_header_state(dec_p3_header_state),
      .dec_p3_header_error(dec_p3_header_error),
      .dec_p3_arm_snoop(dec_p3_arm_snoop),
      .dec_p3_arm_write(dec_p3_arm_write),
      .dec_p3_arm_node(dec_p3_arm_node),
      .dec_p3_event_unlisted(dec_p3_event_unlisted),
      .dec_p3_perf_hit(dec_p3_perf_hit),
      .dec_p3_perf_miss(dec_p3_perf_miss),
      .dec_p3_step(dec_p3_step),
      .dec_p3_pass(dec_p3_pass),
      .dec_p3_wait_snoop(dec_p3_wait_snoop),
      .dec_p3_wait_read(dec_p3_wait_read),
      .dec_p3_read_memory(dec_p3_read_memory),
      .dec_p3_read_buffer(dec_p3_read_buffer),
      .dec_p3_wait_write(dec_p3_wait_write),
      .dec_p3_write_memory(dec_p3_write_memory),
      .dec_p3_wait_ack(dec_p3_wait_ack),
      .dec_p3_wait_sent(dec_p3_wait_sent),
      .dec_p3_atomic(dec_p3_atomic),
      .dec_p3_comp_data(dec_p3_comp_data),
      .dec_p3_comp_data_source(dec_p3_comp_data_source),
      .dec_p3_comp_data_poison(dec_p3_comp_data_poison),
      .dec_p3_response(dec_p3_response),
      .dec_p3_response_end(dec_p3_response_end),
      .dec_p3_response_opcode(dec_p3_response_opcode),
      .dec_p3_response_state(dec_p3_response_state),
      .dec_p3_response_error(dec_p3_response_error),
      .dec_p3_mark_forward(dec_p3_mark_forward),
      .dec_p3_mark_read_unique(dec_p3_mark_read_unique),
      .dec_p3_snoop_target(dec_p3_snoop_target),
      .dec_p3_pin_sf(dec_p3_pin_sf),
      .dec_p3_pin_llt(dec_p3_pin_llt),
      .dec_p3_restore_drop(dec_p3_restore_drop),
      .dec_p3_fenced(dec_p3_fenced),
      .dec_p3_buffer_poison(dec_p3_buffer_poison)
  );

  // P4 command registers
  wire [SET_W-1:0] p3_set = p3_sla[SET_W-1:0];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dir_p4_valid <= 1'b0;
      dir_p4_sf_op <= VH_AOP_NOP;
      dir_p4_llt_op <= VH_AOP_NOP;
      dir_p4_snp_valid <= 1'b0;
      dir_p4_lld_rd_valid <= 1'b0;
      dir_p4_lld_wr_valid <= 1'b0;
      dir_p4_poison_valid <= 1'b0;
      dir_p4_wq_valid <= 1'b0;
      dir_p4_mem_rd_valid <= 1'b0;
      dir_p4_restore_drop_valid <= 1'b0;
      dir_p4_excl_set_valid <= 1'b0;
      dir_p4_excl_clr_valid <= 1'b0;
      dir_p4_wbpend_dec_valid <= 1'b0;
      trk_perf_llc_hit <= 1'b0;
      trk_perf_llc_miss <= 1'b0;
    end else begin
      dir_p4_valid <= dec_p3_write;
      dir_p4_sf_op <= dec_p3_write ? dec_p3_sf_op : VH_AOP_NOP;
      dir_p4_llt_op <= dec_p3_write ? dec_p3_llt_op : VH_AOP_NOP;
      dir_p4_snp_valid <= dec_p3_write && dec_p3_snoop_valid;
      dir_p4_lld_rd_valid <= dec_p3_write && dec_p3_llc_read_valid;
      dir_p4_lld_wr_valid <= dec_p3_write && dec_p3_llc_write_valid;
      dir_p4_poison_valid <= dec_p3_write && dec_p3_buffer_poison;
      dir_p4_wq_valid <= dec_p3_write && dec_p3_write_queue_valid;
      dir_p4_mem_rd_valid <= dec_p3_write && dec_p3_memory_read_valid;
      dir_p4_restore_drop_valid <= dec_p3_write && dec_p3_restore_drop;
      dir_p4_excl_set_valid <= dec_p3_write && dec_p3_excl_set;
      dir_p4_excl_clr_valid <= dec_p3_write && dec_p3_excl_clear;
      dir_p4_wbpend_dec_valid <= dec_p3_write && dec_p3_writeback_pending_decrement;
      trk_perf_llc_hit <= dec_p3_write && dec_p3_perf_hit;
      trk_perf_llc_miss <= dec_p3_write && dec_p3_perf_miss;
    end
  end

  always @(posedge clk) begin
    dir_p4_kind <= p3_kind;
    dir_p4_sla <= p3_sla;
    dir_p4_bi <= p3_idx[`VH_BI_W-1:0];
    dir_p4_sf_state <= dec_p3_sf_state;
    dir_p4_sf_owner <= dec_p3_sf_owner;
    dir_p4_sf_sharers <= dec_p3_sf_sharers;
    dir_p4_sf_unconfirmed <= dec_p3_sf_unconfirmed;
    dir_p4_llt_dirty <= dec_p3_llt_dirty;
    dir_p4_snp_htid <= {1'b0, ent_p3_generation, p3_idx};
    dir_p4_snp_opc <= dec_p3_snoop_opcode;
    dir_p4_snp_line <= ent_p3_address[`VH_PA_W-1:VH_LINE_LSB];
    dir_p4_snp_vec <= dec_p3_snoop_vector;
    dir_p4_snp_fwd_node <= ent_p3_source;
    dir_p4_snp_fwd_txnid <= ent_p3_txnid;
    dir_p4_snp_owner_valid <= sf_p3_hit && ((sf_p3_state == VH_SF_U) || (sf_p3_state == VH_SF_O));
    dir_p4_snp_owner <= sf_p3_owner;
    dir_p4_lld_rd_set <= p3_set;
    dir_p4_lld_rd_way <= llt_p3_way;
    dir_p4_lld_rd_trk <= p3_idx;
    dir_p4_lld_rd_dst <= dec_p3_llc_read_destination;
    dir_p4_lld_rd_dirty <= llt_p3_hit && llt_p3_dirty;
    dir_p4_lld_wr_set <= p3_set;
    dir_p4_lld_wr_way <= llt_p3_way;
    dir_p4_lld_wr_buf <= dec_p3_llc_write_buffer;
    dir_p4_lld_wr_wq <= dec_p3_llc_write_queue;
    dir_p4_poison_trk <= p3_idx;
    dir_p4_wq_line <= dec_p3_write_queue_line;
    dir_p4_wq_src_llc <= dec_p3_write_queue_from_llc;
    dir_p4_wq_set <= p3_set;
    dir_p4_wq_way <= llt_p3_way;
    dir_p4_wq_buf <= dec_p3_write_queue_buffer;
    dir_p4_wq_notify <= dec_p3_write_queue_notify;
    dir_p4_wq_trk <= p3_idx;
    dir_p4_mem_rd_line <= ent_p3_address[`VH_PA_W-1:VH_LINE_LSB];
    dir_p4_mem_rd_trk <= p3_idx;
    dir_p4_mem_rd_dst <= dec_p3_memory_read_destination;
    dir_p4_restore_drop_slot <= p3_idx[VH_WQ_SLOT_W-1:0];
    dir_p4_excl_set_rq <= ent_p3_source[`VH_RQ_W-1:0];
    dir_p4_wbpend_dec_node <= ent_p3_source[`VH_CORE_W-1:0];
  end

  // Events: one logged per cycle, every one counted
  wire                ev_unl = dec_p3_write && dec_p3_event_unlisted;
  reg  [`VH_EV_N-1:0] ev_bits;
  always @* begin
    ev_bits = {`VH_EV_N{1'b0}};
    if (ev_tmo) ev_bits[VH_EV_TRK_TIMEOUT] = 1'b1;
    if (ev_unl) ev_bits[VH_EV_WB_UNLISTED] = 1'b1;
    if (ev_ack_stray) ev_bits[VH_EV_ACK_STRAY] = 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_ev_valid <= 1'b0;
      trk_ev_cnt   <= {`VH_EV_N{1'b0}};
    end else begin
      trk_ev_valid <= ev_tmo || ev_unl || ev_ack_stray;
      trk_ev_cnt   <= ev_bits;
    end
  end

  always @(posedge clk) begin
    if (ev_tmo) begin
      trk_ev_class <= VH_EV_TRK_TIMEOUT;
      trk_ev_addr  <= ev_tmo_addr;
      trk_ev_node  <= ev_tmo_node;
      trk_ev_info  <= {10'd0, ev_tmo_idx};
    end else if (ev_unl) begin
      trk_ev_class <= VH_EV_WB_UNLISTED;
      trk_ev_addr  <= ent_p3_address;
      trk_ev_node  <= ent_p3_source;
      trk_ev_info  <= {5'd0, ent_p3_opcode, p3_idx};
    end else begin
      trk_ev_class <= VH_EV_ACK_STRAY;
      trk_ev_addr  <= 48'd0;
      trk_ev_node  <= ev_ack_node;
      trk_ev_info  <= {7'd0, ev_ack_htid};
    end
  end

endmodule
