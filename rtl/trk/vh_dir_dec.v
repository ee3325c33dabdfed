// Directory decision for the op in P3.
// We combine the op's tracker state with the SF and LLC lookups and either replay the op,
// writing nothing, or produce every P4 command and the tracker's next waits. A request's
// pass is chosen in vh_dir_req, or in vh_dir_io for CleanShared, MakeInvalid, WriteNoSnp and
// atomics. Here we turn its intent, or the line written by a back-invalidation or a restored
// write-queue entry, into SF and LLC commands, add the victim write and the way pins, and
// decide the replay.
`include "vh_widths.vh"

module vh_dir_dec (
    input wire op_valid,
    input wire [`VH_OPK_W-1:0] op_kind,
    input wire [`VH_TRK_W-1:0] op_idx,
    input wire [`VH_SLA_W-1:0] op_sla,
    input wire [`VH_SLICE_W-1:0] strap_slice_idx,

    // tracker view, registered at P2
    input wire [`VH_REQ_OPC_W-1:0] ent_p3_opcode,
    input wire [`VH_NODE_W-1:0] ent_p3_source,
    input wire [`VH_PA_W-1:0] ent_p3_address,
    input wire [`VH_STEP_W-1:0] ent_p3_step,
    input wire ent_p3_mark_forward,
    input wire ent_p3_mark_read_unique,
    input wire [`VH_CORE_W-1:0] ent_p3_snoop_target,
    input wire [`VH_CORE_N-1:0] ent_p3_keep_sharers,
    input wire ent_p3_owner_valid,
    input wire [`VH_CORE_W-1:0] ent_p3_owner,
    input wire ent_p3_owner_dirty,
    input wire ent_p3_forwarded,
    input wire ent_p3_data_home,
    input wire ent_p3_passed_dirty,
    input wire ent_p3_data_invalid,
    input wire ent_p3_data_missing,
    input wire ent_p3_snoop_lost,
    input wire ent_p3_read_buffer,
    input wire ent_p3_atomic_wrote,
    input wire [`VH_RESP_W-1:0] ent_p3_header_state,
    input wire [`VH_ERR_W-1:0] ent_p3_header_error,
    input wire ent_p3_fenced,

    // lookups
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

    // result
    output reg dec_p3_replay,
    output reg dec_p3_park,
    output wire dec_p3_write,
    output reg [`VH_AOP_W-1:0] dec_p3_sf_op,
    output reg [`VH_SF_STATE_W-1:0] dec_p3_sf_state,
    output reg [`VH_CORE_W-1:0] dec_p3_sf_owner,
    output reg [`VH_CORE_N-1:0] dec_p3_sf_sharers,
    output reg dec_p3_sf_unconfirmed,
    output reg [`VH_AOP_W-1:0] dec_p3_llt_op,
    output reg dec_p3_llt_dirty,
    output wire dec_p3_snoop_valid,
    output wire [`VH_SNP_OPC_W-1:0] dec_p3_snoop_opcode,
    output wire [`VH_CORE_N-1:0] dec_p3_snoop_vector,
    output wire dec_p3_llc_read_valid,
    output wire [`VH_DST_W-1:0] dec_p3_llc_read_destination,
    output reg dec_p3_llc_write_valid,
    output reg [`VH_BUF_W-1:0] dec_p3_llc_write_buffer,
    output reg dec_p3_llc_write_queue,
    output reg dec_p3_write_queue_valid,
    output reg [`VH_LINE_W-1:0] dec_p3_write_queue_line,
    output reg dec_p3_write_queue_from_llc,
    output reg [`VH_BUF_W-1:0] dec_p3_write_queue_buffer,
    output reg dec_p3_write_queue_notify,
    output wire dec_p3_memory_read_valid,
    output wire [`VH_DST_W-1:0] dec_p3_memory_read_destination,
    output wire dec_p3_excl_set,
    output wire dec_p3_excl_clear,
    output wire dec_p3_writeback_pending_decrement,
    output wire dec_p3_header_valid,
    output wire [`VH_RESP_W-1:0] dec_p3_header_state,
    output wire [`VH_ERR_W-1:0] dec_p3_header_error,
    output wire dec_p3_arm_snoop,
    output wire dec_p3_arm_write,
    output wire [`VH_NODE_W-1:0] dec_p3_arm_node,
    output wire dec_p3_event_unlisted,
    output wire dec_p3_perf_hit,
    output wire dec_p3_perf_miss,

    // tracker update
    output wire [`VH_STEP_W-1:0] dec_p3_step,
    output wire dec_p3_pass,
    output wire dec_p3_wait_snoop,
    output wire dec_p3_wait_read,
    output wire dec_p3_read_memory,
    output wire dec_p3_read_buffer,
    output reg dec_p3_wait_write,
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
    output reg [`VH_PIN_OP_W-1:0] dec_p3_pin_sf,
    output reg [`VH_PIN_OP_W-1:0] dec_p3_pin_llt,
    output wire dec_p3_restore_drop,
    output wire dec_p3_fenced,
    output wire dec_p3_buffer_poison
);

  // The shared include files define names for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  `include "vh_flit.vh"
  `include "vh_func.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [VH_PIN_OP_W-1:0] PIN_KEEP = 2'd0;
  localparam [VH_PIN_OP_W-1:0] PIN_SET = 2'd1;
  localparam [VH_PIN_OP_W-1:0] PIN_CLEAR = 2'd2;

  localparam [VH_STEP_W-1:0] STEP_LOOKUP = 2'd0;
  localparam [VH_STEP_W-1:0] STEP_COMMIT = 2'd1;
  localparam [VH_STEP_W-1:0] STEP_FINAL = 2'd2;

  wire is_req = (op_kind == VH_OPK_REQ);
  wire is_bia = (op_kind == VH_OPK_BIA);
  wire is_berr = (op_kind == VH_OPK_BERR);
  wire llc_hit = llt_p3_hit;
  wire llc_dirty = llt_p3_hit && llt_p3_dirty;
  wire [VH_LINE_W-1:0] requester_line = ent_p3_address[47:6];
  wire [VH_LINE_W-1:0] victim_line = vh_line_of_sla(llt_p3_victim_sla, strap_slice_idx);

  // A dirty LLC copy or a core owner means a newer write of the line was accepted after the
  // failed one. The restore then writes nothing, because the failed data would replace the
  // newer line or sit dirty beside the owner's copy.
  wire has_owner = sf_p3_hit && ((sf_p3_state == VH_SF_U) || (sf_p3_state == VH_SF_O));
  assign dec_p3_restore_drop = is_berr && (llc_dirty || has_owner);

  // Request classes
  wire sf_write;
  wire [VH_SF_STATE_W-1:0] sf_new_state;
  wire [VH_CORE_W-1:0] sf_new_owner;
  wire [VH_CORE_N-1:0] sf_new_sharers;
  wire request_llc_write;
  wire request_llc_write_dirty;
  wire llc_invalidate;
  wire llc_touch;
  wire request_write_queue_valid;
  wire request_write_queue_from_llc;
  wire request_write_queue_notify;
  wire request_wait_write;


  // Request decisions of both deciders, vh_dir_io for the requests it serves
  wire req_p3_snoop_valid;
  wire [`VH_SNP_OPC_W-1:0] req_p3_snoop_opcode;
  wire [`VH_CORE_N-1:0] req_p3_snoop_vector;
  wire [`VH_CORE_W-1:0] req_p3_snoop_target;
  wire req_p3_arm_snoop;
  wire req_p3_wait_snoop;
  wire req_p3_excl_clear;
  wire req_p3_llc_read_valid;
  wire [`VH_DST_W-1:0] req_p3_llc_read_destination;
  wire req_p3_memory_read_valid;
  wire [`VH_DST_W-1:0] req_p3_memory_read_destination;
  wire req_p3_write_queue_valid;
  wire req_p3_write_queue_from_llc;
  wire req_p3_write_queue_notify;
  wire req_p3_header_valid;
  wire req_p3_pass;
  wire [`VH_STEP_W-1:0] req_p3_step;
  wire req_p3_wait_read;
  wire req_p3_read_memory;
  wire req_p3_read_buffer;
  wire req_p3_wait_write;
  wire req_p3_write_memory;
  wire req_p3_wait_sent;
  wire req_p3_atomic;
  wire req_p3_comp_data;
  wire req_p3_comp_data_source;
  wire req_p3_comp_data_poison;
  wire req_p3_response;
  wire req_p3_response_end;
  wire [`VH_ERR_W-1:0] req_p3_response_error;
  wire req_p3_sf_write;
  wire [`VH_SF_STATE_W-1:0] req_p3_sf_state;
  wire [`VH_CORE_W-1:0] req_p3_sf_owner;
  wire [`VH_CORE_N-1:0] req_p3_sf_sharers;
  wire req_p3_llc_write;
  wire req_p3_llc_write_dirty;
  wire req_p3_llc_invalidate;
  wire req_p3_llc_touch;
  wire io_p3_snoop_valid;
  wire [`VH_SNP_OPC_W-1:0] io_p3_snoop_opcode;
  wire [`VH_CORE_N-1:0] io_p3_snoop_vector;
  wire [`VH_CORE_W-1:0] io_p3_snoop_target;
  wire io_p3_arm_snoop;
  wire io_p3_wait_snoop;
  wire io_p3_excl_clear;
  wire io_p3_llc_read_valid;
  wire [`VH_DST_W-1:0] io_p3_llc_read_destination;
  wire io_p3_memory_read_valid;
  wire [`VH_DST_W-1:0] io_p3_memory_read_destination;
  wire io_p3_write_queue_valid;
  wire io_p3_write_queue_from_llc;
  wire io_p3_write_queue_notify;
  wire io_p3_header_valid;
  wire io_p3_pass;
  wire [`VH_STEP_W-1:0] io_p3_step;
  wire io_p3_wait_read;
  wire io_p3_read_memory;
  wire io_p3_read_buffer;
  wire io_p3_wait_write;
  wire io_p3_write_memory;
  wire io_p3_wait_sent;
  wire io_p3_atomic;
  wire io_p3_comp_data;
  wire io_p3_comp_data_source;
  wire io_p3_comp_data_poison;
  wire io_p3_response;
  wire io_p3_response_end;
  wire [`VH_ERR_W-1:0] io_p3_response_error;
  wire io_p3_sf_write;
  wire [`VH_SF_STATE_W-1:0] io_p3_sf_state;
  wire [`VH_CORE_W-1:0] io_p3_sf_owner;
  wire [`VH_CORE_N-1:0] io_p3_sf_sharers;
  wire io_p3_llc_write;
  wire io_p3_llc_write_dirty;
  wire io_p3_llc_invalidate;
  wire io_p3_llc_touch;
  wire req_p3_excl_set;
  wire req_p3_writeback_pending_decrement;
  wire [`VH_RESP_W-1:0] req_p3_header_state;
  wire [`VH_ERR_W-1:0] req_p3_header_error;
  wire req_p3_arm_write;
  wire req_p3_event_unlisted;
  wire req_p3_perf_hit;
  wire req_p3_perf_miss;
  wire req_p3_wait_ack;
  wire [`VH_RSP_OPC_W-1:0] req_p3_response_opcode;
  wire [`VH_RESP_W-1:0] req_p3_response_state;
  wire request_io;
  wire request_owner_lost;
  wire request_data_home;
  wire request_data_ok;

  vh_dir_req u_req (
      .op_kind(op_kind),
      .ent_p3_opcode(ent_p3_opcode),
      .ent_p3_source(ent_p3_source),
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
      .ent_p3_header_state(ent_p3_header_state),
      .ent_p3_header_error(ent_p3_header_error),
      .sf_p3_hit(sf_p3_hit),
      .sf_p3_state(sf_p3_state),
      .sf_p3_owner(sf_p3_owner),
      .sf_p3_sharers(sf_p3_sharers),
      .sf_p3_unconfirmed(sf_p3_unconfirmed),
      .llt_p3_hit(llt_p3_hit),
      .llt_p3_dirty(llt_p3_dirty),
      .excl_p3_ok(excl_p3_ok),
      .mem_p3_wq_match(mem_p3_wq_match),
      .snp_wbpend_nz(snp_wbpend_nz),
      .req_p3_sf_write(req_p3_sf_write),
      .req_p3_sf_state(req_p3_sf_state),
      .req_p3_sf_owner(req_p3_sf_owner),
      .req_p3_sf_sharers(req_p3_sf_sharers),
      .req_p3_llc_write(req_p3_llc_write),
      .req_p3_llc_write_dirty(req_p3_llc_write_dirty),
      .req_p3_llc_invalidate(req_p3_llc_invalidate),
      .req_p3_llc_touch(req_p3_llc_touch),
      .req_p3_snoop_valid(req_p3_snoop_valid),
      .req_p3_snoop_opcode(req_p3_snoop_opcode),
      .req_p3_snoop_vector(req_p3_snoop_vector),
      .req_p3_llc_read_valid(req_p3_llc_read_valid),
      .req_p3_llc_read_destination(req_p3_llc_read_destination),
      .req_p3_write_queue_valid(req_p3_write_queue_valid),
      .req_p3_write_queue_from_llc(req_p3_write_queue_from_llc),
      .req_p3_write_queue_notify(req_p3_write_queue_notify),
      .req_p3_memory_read_valid(req_p3_memory_read_valid),
      .req_p3_memory_read_destination(req_p3_memory_read_destination),
      .req_p3_excl_set(req_p3_excl_set),
      .req_p3_excl_clear(req_p3_excl_clear),
      .req_p3_writeback_pending_decrement(req_p3_writeback_pending_decrement),
      .req_p3_header_valid(req_p3_header_valid),
      .req_p3_header_state(req_p3_header_state),
      .req_p3_header_error(req_p3_header_error),
      .req_p3_arm_snoop(req_p3_arm_snoop),
      .req_p3_arm_write(req_p3_arm_write),
      .req_p3_arm_node(dec_p3_arm_node),
      .req_p3_event_unlisted(req_p3_event_unlisted),
      .req_p3_perf_hit(req_p3_perf_hit),
      .req_p3_perf_miss(req_p3_perf_miss),
      .req_p3_step(req_p3_step),
      .req_p3_pass(req_p3_pass),
      .req_p3_wait_snoop(req_p3_wait_snoop),
      .req_p3_wait_read(req_p3_wait_read),
      .req_p3_read_memory(req_p3_read_memory),
      .req_p3_read_buffer(req_p3_read_buffer),
      .req_p3_wait_write(req_p3_wait_write),
      .req_p3_write_memory(req_p3_write_memory),
      .req_p3_wait_ack(req_p3_wait_ack),
      .req_p3_wait_sent(req_p3_wait_sent),
      .req_p3_atomic(req_p3_atomic),
      .req_p3_comp_data(req_p3_comp_data),
      .req_p3_comp_data_source(req_p3_comp_data_source),
      .req_p3_comp_data_poison(req_p3_comp_data_poison),
      .req_p3_response(req_p3_response),
      .req_p3_response_end(req_p3_response_end),
      .req_p3_response_opcode(req_p3_response_opcode),
      .req_p3_response_state(req_p3_response_state),
      .req_p3_response_error(req_p3_response_error),
      .req_p3_mark_forward(dec_p3_mark_forward),
      .req_p3_mark_read_unique(dec_p3_mark_read_unique),
      .req_p3_snoop_target(req_p3_snoop_target),
      .req_p3_io(request_io),
      .req_p3_owner_lost(request_owner_lost),
      .req_p3_data_home(request_data_home),
      .req_p3_data_ok(request_data_ok)
  );

  vh_dir_io u_io (
      .ent_p3_opcode(ent_p3_opcode),
      .ent_p3_step(ent_p3_step),
      .ent_p3_snoop_target(ent_p3_snoop_target),
      .ent_p3_keep_sharers(ent_p3_keep_sharers),
      .ent_p3_owner_valid(ent_p3_owner_valid),
      .ent_p3_owner(ent_p3_owner),
      .ent_p3_owner_dirty(ent_p3_owner_dirty),
      .ent_p3_passed_dirty(ent_p3_passed_dirty),
      .ent_p3_data_missing(ent_p3_data_missing),
      .ent_p3_atomic_wrote(ent_p3_atomic_wrote),
      .sf_p3_hit(sf_p3_hit),
      .sf_p3_state(sf_p3_state),
      .sf_p3_owner(sf_p3_owner),
      .sf_p3_sharers(sf_p3_sharers),
      .llt_p3_hit(llt_p3_hit),
      .llt_p3_dirty(llt_p3_dirty),
      .owner_lost(request_owner_lost),
      .data_home(request_data_home),
      .data_ok(request_data_ok),
      .io_p3_snoop_valid(io_p3_snoop_valid),
      .io_p3_snoop_opcode(io_p3_snoop_opcode),
      .io_p3_snoop_vector(io_p3_snoop_vector),
      .io_p3_snoop_target(io_p3_snoop_target),
      .io_p3_arm_snoop(io_p3_arm_snoop),
      .io_p3_wait_snoop(io_p3_wait_snoop),
      .io_p3_excl_clear(io_p3_excl_clear),
      .io_p3_llc_read_valid(io_p3_llc_read_valid),
      .io_p3_llc_read_destination(io_p3_llc_read_destination),
      .io_p3_memory_read_valid(io_p3_memory_read_valid),
      .io_p3_memory_read_destination(io_p3_memory_read_destination),
      .io_p3_write_queue_valid(io_p3_write_queue_valid),
      .io_p3_write_queue_from_llc(io_p3_write_queue_from_llc),
      .io_p3_write_queue_notify(io_p3_write_queue_notify),
      .io_p3_header_valid(io_p3_header_valid),
      .io_p3_pass(io_p3_pass),
      .io_p3_step(io_p3_step),
      .io_p3_wait_read(io_p3_wait_read),
      .io_p3_read_memory(io_p3_read_memory),
      .io_p3_read_buffer(io_p3_read_buffer),
      .io_p3_wait_write(io_p3_wait_write),
      .io_p3_write_memory(io_p3_write_memory),
      .io_p3_wait_sent(io_p3_wait_sent),
      .io_p3_atomic(io_p3_atomic),
      .io_p3_comp_data(io_p3_comp_data),
      .io_p3_comp_data_source(io_p3_comp_data_source),
      .io_p3_comp_data_poison(io_p3_comp_data_poison),
      .io_p3_response(io_p3_response),
      .io_p3_response_end(io_p3_response_end),
      .io_p3_response_error(io_p3_response_error),
      .io_p3_sf_write(io_p3_sf_write),
      .io_p3_sf_state(io_p3_sf_state),
      .io_p3_sf_owner(io_p3_sf_owner),
      .io_p3_sf_sharers(io_p3_sf_sharers),
      .io_p3_llc_write(io_p3_llc_write),
      .io_p3_llc_write_dirty(io_p3_llc_write_dirty),
      .io_p3_llc_invalidate(io_p3_llc_invalidate),
      .io_p3_llc_touch(io_p3_llc_touch)
  );

  // Fenced requester. Its pass ends the request with the error completion of a malformed
  // request, sends no snoop and leaves the SF and memory alone. A completion that has already
  // left (the CompDBIDResp of a write, the CompData of an atomic or of a forwarded read) is not
  // sent a second time.
  wire fenced_request = is_req && ent_p3_fenced;

  // A CleanShared past its lookup runs on as usual, because its later passes only record the
  // owner's answer, write the line home and take it back after a failed write. Cutting it short
  // would leave a clean owner listed in U beside the failed write. Only its Comp is the error
  // completion.
  wire fenced_clean = fenced_request && (ent_p3_opcode == VH_REQ_CLEAN_SHARED) &&
      (ent_p3_step != STEP_LOOKUP);
  wire fenced_pass = fenced_request && !fenced_clean;
  wire fenced_read = (ent_p3_opcode == VH_REQ_RD_SHARED) || (ent_p3_opcode == VH_REQ_RD_UNIQUE) ||
      (ent_p3_opcode == VH_REQ_RD_NOSNP) || (ent_p3_opcode == VH_REQ_EXCL_LOAD) ||
      (ent_p3_opcode == VH_REQ_PREFETCH);
  wire fenced_atomic = (ent_p3_opcode >= VH_REQ_ATOM_ADD) && (ent_p3_opcode <= VH_REQ_ATOM_UMAX);
  wire fenced_writeback = (ent_p3_opcode == VH_REQ_WB_DIRTY) || (ent_p3_opcode == VH_REQ_WB_CLEAN);
  wire op_write_no_snoop = (ent_p3_opcode == VH_REQ_WR_NOSNP_FULL) ||
      (ent_p3_opcode == VH_REQ_WR_NOSNP_PTL);
  wire completion_left = (fenced_writeback && (ent_p3_step != STEP_LOOKUP)) || op_write_no_snoop ||
      (fenced_atomic && (ent_p3_step == STEP_FINAL)) ||
      (fenced_read && ent_p3_mark_forward && ent_p3_forwarded);
  wire fenced_upgrade = (ent_p3_opcode == VH_REQ_UPGRADE) || (ent_p3_opcode == VH_REQ_EXCL_STORE);
  wire fenced_data = !completion_left && (fenced_read || fenced_atomic);
  wire fenced_comp = !completion_left && !fenced_read && !fenced_atomic;

  // A snooped owner's dirty data in the buffer is the only copy left, because the owner
  // gave its line up to the snoop. The pass puts it into the LLC dirty instead of dropping it.
  // A ReadNoSnp is left out, because SnpOnce leaves the owner its copy.
  wire owner_line_home = request_data_home && (ent_p3_passed_dirty || ent_p3_data_missing);
  wire fenced_keep_line = fenced_pass && owner_line_home && (fenced_read || fenced_upgrade) &&
      (ent_p3_opcode != VH_REQ_RD_NOSNP);

  // The owner's line is also the only copy when it forwarded its dirty line to the fenced
  // requester and gave up its own, or when the buffer may hold the fenced node's bytes merged
  // over it. The LLC then takes the line with every chunk poisoned.
  wire forward_dirty = ent_p3_mark_forward && ent_p3_forwarded && ent_p3_passed_dirty &&
      !ent_p3_owner_valid && !request_data_home;
  wire fenced_poison_line = fenced_pass && (((fenced_read || fenced_upgrade) && forward_dirty) ||
      ((op_write_no_snoop || fenced_atomic) && owner_line_home));
  wire fenced_write = fenced_keep_line || fenced_poison_line;

  assign dec_p3_fenced = op_valid && fenced_request;
  assign dec_p3_buffer_poison = fenced_poison_line;
  assign dec_p3_excl_set = !fenced_pass && req_p3_excl_set;
  assign dec_p3_writeback_pending_decrement = !fenced_pass && req_p3_writeback_pending_decrement;
  assign dec_p3_header_state = fenced_request ? VH_ST_I : req_p3_header_state;
  assign dec_p3_header_error = fenced_request ? VH_ERR_DERR : req_p3_header_error;
  assign dec_p3_arm_write = !fenced_pass && req_p3_arm_write;
  assign dec_p3_event_unlisted = !fenced_pass && req_p3_event_unlisted;
  assign dec_p3_perf_hit = !fenced_pass && req_p3_perf_hit;
  assign dec_p3_perf_miss = !fenced_pass && req_p3_perf_miss;
  assign dec_p3_wait_ack = !fenced_pass && req_p3_wait_ack;
  assign dec_p3_response_opcode = fenced_request ? VH_RSP_COMP : req_p3_response_opcode;
  assign dec_p3_response_state = fenced_request ? VH_ST_I : req_p3_response_state;

  assign dec_p3_snoop_valid = !fenced_pass && (request_io ? io_p3_snoop_valid : req_p3_snoop_valid);
  assign dec_p3_snoop_opcode = request_io ? io_p3_snoop_opcode : req_p3_snoop_opcode;
  assign dec_p3_snoop_vector = request_io ? io_p3_snoop_vector : req_p3_snoop_vector;
  assign dec_p3_snoop_target = request_io ? io_p3_snoop_target : req_p3_snoop_target;
  assign dec_p3_arm_snoop = !fenced_pass && (request_io ? io_p3_arm_snoop : req_p3_arm_snoop);
  assign dec_p3_wait_snoop = !fenced_pass && (request_io ? io_p3_wait_snoop : req_p3_wait_snoop);
  assign dec_p3_excl_clear = !fenced_pass && (request_io ? io_p3_excl_clear : req_p3_excl_clear);
  assign dec_p3_llc_read_valid = !fenced_pass && (request_io ? io_p3_llc_read_valid : req_p3_llc_read_valid);
  assign dec_p3_llc_read_destination = request_io ? io_p3_llc_read_destination : req_p3_llc_read_destination;
  assign dec_p3_memory_read_valid = !fenced_pass && (request_io ? io_p3_memory_read_valid : req_p3_memory_read_valid);
  assign dec_p3_memory_read_destination = request_io ? io_p3_memory_read_destination : req_p3_memory_read_destination;
  assign request_write_queue_valid = !fenced_pass &&
      (request_io ? io_p3_write_queue_valid : req_p3_write_queue_valid);
  assign request_write_queue_from_llc = request_io ? io_p3_write_queue_from_llc : req_p3_write_queue_from_llc;
  assign request_write_queue_notify = request_io ? io_p3_write_queue_notify : req_p3_write_queue_notify;
  assign dec_p3_header_valid = fenced_pass ? fenced_data : (request_io ? io_p3_header_valid : req_p3_header_valid);
  assign dec_p3_pass = !fenced_pass && (request_io ? io_p3_pass : req_p3_pass);
  assign dec_p3_step = fenced_pass ? ent_p3_step : (request_io ? io_p3_step : req_p3_step);
  assign dec_p3_wait_read = !fenced_pass && (request_io ? io_p3_wait_read : req_p3_wait_read);
  assign dec_p3_read_memory = !fenced_pass && (request_io ? io_p3_read_memory : req_p3_read_memory);
  assign dec_p3_read_buffer = !fenced_pass && (request_io ? io_p3_read_buffer : req_p3_read_buffer);
  assign request_wait_write = !fenced_pass && (request_io ? io_p3_wait_write : req_p3_wait_write);
  assign dec_p3_write_memory = !fenced_pass &&
      (request_io ? io_p3_write_memory : req_p3_write_memory);
  assign dec_p3_wait_sent = fenced_pass ? fenced_data : (request_io ? io_p3_wait_sent : req_p3_wait_sent);
  assign dec_p3_atomic = !fenced_pass && (request_io ? io_p3_atomic : req_p3_atomic);
  assign dec_p3_comp_data = fenced_pass ? fenced_data : (request_io ? io_p3_comp_data : req_p3_comp_data);
  assign dec_p3_comp_data_source = fenced_pass ? fenced_atomic : (request_io ? io_p3_comp_data_source : req_p3_comp_data_source);
  assign dec_p3_comp_data_poison = fenced_pass || (request_io ? io_p3_comp_data_poison : req_p3_comp_data_poison);
  assign dec_p3_response = fenced_pass ? fenced_comp :
      (request_io ? io_p3_response : req_p3_response);
  assign dec_p3_response_end = fenced_pass ? 1'b0 :
      (request_io ? io_p3_response_end : req_p3_response_end);
  assign dec_p3_response_error = fenced_request ? VH_ERR_DERR : (request_io ? io_p3_response_error : req_p3_response_error);
  assign sf_write = !fenced_pass && (request_io ? io_p3_sf_write : req_p3_sf_write);
  assign sf_new_state = request_io ? io_p3_sf_state : req_p3_sf_state;
  assign sf_new_owner = request_io ? io_p3_sf_owner : req_p3_sf_owner;
  assign sf_new_sharers = request_io ? io_p3_sf_sharers : req_p3_sf_sharers;
  assign request_llc_write = fenced_pass ? (fenced_keep_line || fenced_poison_line) :
      (request_io ? io_p3_llc_write : req_p3_llc_write);
  assign request_llc_write_dirty = fenced_pass || (request_io ? io_p3_llc_write_dirty : req_p3_llc_write_dirty);
  assign llc_invalidate = !fenced_pass && (request_io ? io_p3_llc_invalidate : req_p3_llc_invalidate);
  assign llc_touch = !fenced_pass && (request_io ? io_p3_llc_touch : req_p3_llc_touch);

  // Unconfirmed mark. A request's first pass clears it when its job covers every listed core but
  // the requester, and any pass after a job that left a core unanswered sets it again. A pass
  // that would write nothing else rewrites the entry just for the mark.
  wire [VH_CORE_N-1:0] requester_bit = (ent_p3_source < VH_IO_BASE) ?
      ({{(VH_CORE_N - 1) {1'b0}}, 1'b1} << ent_p3_source[VH_CORE_W-1:0]) : {VH_CORE_N{1'b0}};
  wire [VH_CORE_N-1:0] listed = sf_p3_hit ? (sf_p3_sharers | (has_owner ?
      ({{(VH_CORE_N - 1) {1'b0}}, 1'b1} << sf_p3_owner) : {VH_CORE_N{1'b0}})) : {VH_CORE_N{1'b0}};
  wire [VH_CORE_N-1:0] job_cover = dec_p3_snoop_valid ? dec_p3_snoop_vector : {VH_CORE_N{1'b0}};
  wire mark_keeps = (ent_p3_opcode == VH_REQ_RD_NOSNP) || (ent_p3_opcode == VH_REQ_CLEAN_SHARED) ||
      ((ent_p3_opcode == VH_REQ_EXCL_STORE) && !excl_p3_ok);
  wire mark_clear = (ent_p3_step == STEP_LOOKUP) && !mark_keeps &&
      ~|(listed & ~requester_bit & ~job_cover);
  wire mark_next = ent_p3_snoop_lost || (sf_p3_hit && sf_p3_unconfirmed && !mark_clear);
  wire mark_only = is_req && !fenced_pass && !sf_write && ent_p3_snoop_lost && sf_p3_hit && !sf_p3_unconfirmed;

  // Array commands
  reg llc_write;
  reg llc_write_dirty;

  always @* begin
    dec_p3_sf_op = VH_AOP_NOP;
    dec_p3_sf_state = VH_SF_I;
    dec_p3_sf_owner = 5'd0;
    dec_p3_sf_sharers = 32'd0;
    dec_p3_sf_unconfirmed = 1'b0;
    dec_p3_llt_op = VH_AOP_NOP;
    dec_p3_llt_dirty = 1'b0;
    dec_p3_llc_write_valid = 1'b0;
    dec_p3_llc_write_buffer = {1'b0, op_idx};
    dec_p3_llc_write_queue = 1'b0;
    dec_p3_write_queue_valid = request_write_queue_valid;
    dec_p3_write_queue_line = requester_line;
    dec_p3_write_queue_from_llc = request_write_queue_from_llc;
    dec_p3_write_queue_buffer = {1'b0, op_idx};
    dec_p3_write_queue_notify = request_write_queue_notify;
    dec_p3_wait_write = request_wait_write;
    dec_p3_pin_sf = PIN_KEEP;
    dec_p3_pin_llt = PIN_KEEP;
    llc_write = request_llc_write;
    llc_write_dirty = request_llc_write_dirty;

    // Back-invalidation data and restored write-queue lines go in dirty
    if (is_bia || (is_berr && !dec_p3_restore_drop)) begin
      llc_write = 1'b1;
      llc_write_dirty = 1'b1;
      dec_p3_llc_write_queue = is_berr;
      dec_p3_llc_write_buffer = is_bia ? {4'b1000, op_idx[2:0]} : {2'b00, op_idx[4:0]};
    end

    // SF command
    if (sf_write) begin
      if (sf_new_sharers != 32'd0) begin
        dec_p3_sf_op = sf_p3_hit ? VH_AOP_UPD : VH_AOP_ALLOC;
        dec_p3_sf_state = (sf_new_state == VH_SF_I) ? VH_SF_S : sf_new_state;
        dec_p3_sf_owner = sf_new_owner;
        dec_p3_sf_sharers = sf_new_sharers;
        dec_p3_sf_unconfirmed = mark_next;
      end else begin
        dec_p3_sf_op = sf_p3_hit ? VH_AOP_INV : VH_AOP_NOP;
      end
    end else if (mark_only && (sf_p3_sharers != 32'd0)) begin
      dec_p3_sf_op = VH_AOP_UPD;
      dec_p3_sf_state = sf_p3_state;
      dec_p3_sf_owner = sf_p3_owner;
      dec_p3_sf_sharers = sf_p3_sharers;
      dec_p3_sf_unconfirmed = 1'b1;
    end

    // LLC command, with the fill from the buffer when data is written. A CleanShared at
    // lookup or commit only cleans the tag, and later fills come from its buffer after a
    // failed write.
    if (llc_write) begin
      dec_p3_llt_op = llc_hit ? VH_AOP_UPD : VH_AOP_ALLOC;
      dec_p3_llt_dirty = llc_write_dirty;
      if (!(is_req && (ent_p3_opcode == VH_REQ_CLEAN_SHARED) &&
            ((ent_p3_step == STEP_LOOKUP) || (ent_p3_step == STEP_COMMIT)))) begin
        dec_p3_llc_write_valid = 1'b1;
        dec_p3_wait_write = 1'b1;
      end
    end else if (llc_invalidate) begin
      dec_p3_llt_op = llc_hit ? VH_AOP_INV : VH_AOP_NOP;
    end else if (llc_touch && llc_hit) begin
      dec_p3_llt_op = VH_AOP_UPD;
      dec_p3_llt_dirty = llc_dirty;
    end

    // A dirty LLC victim goes to memory
    if ((dec_p3_llt_op == VH_AOP_ALLOC) && llt_p3_victim_valid && llt_p3_victim_dirty) begin
      dec_p3_write_queue_valid = 1'b1;
      dec_p3_write_queue_from_llc = 1'b1;
      dec_p3_write_queue_notify = 1'b0;
      dec_p3_write_queue_line = victim_line;
    end

    // Ways held until the tracker frees
    if ((dec_p3_sf_op == VH_AOP_UPD) || (dec_p3_sf_op == VH_AOP_ALLOC)) dec_p3_pin_sf = PIN_SET;
    else if (dec_p3_sf_op == VH_AOP_INV) dec_p3_pin_sf = PIN_CLEAR;
    else if (sf_p3_hit) dec_p3_pin_sf = PIN_SET;
    if ((dec_p3_llt_op == VH_AOP_UPD) || (dec_p3_llt_op == VH_AOP_ALLOC)) dec_p3_pin_llt = PIN_SET;
    else if (dec_p3_llt_op == VH_AOP_INV) dec_p3_pin_llt = PIN_CLEAR;
    else if (llc_hit) dec_p3_pin_llt = PIN_SET;

    // A fenced pass lets go of its ways unless it still writes the LLC
    if (fenced_pass) begin
      dec_p3_pin_sf = PIN_CLEAR;
      if (dec_p3_llt_op == VH_AOP_NOP) dec_p3_pin_llt = PIN_CLEAR;
    end

    // Replay when a resource is missing; nothing is written then
    dec_p3_park   = is_req && sf_p3_bi_hit;
    dec_p3_replay = 1'b0;
    if (is_req || is_bia || is_berr) begin
      if (llt_p3_replay) dec_p3_replay = 1'b1;
      if (is_req && (sf_p3_replay || sf_p3_bi_hit)) dec_p3_replay = 1'b1;
      // A restore waits while its line is in the back-invalidation buffer. An owner that the
      // buffer holds cannot be seen in the SF, and its reinstall would then sit beside the
      // restored dirty copy.
      if (is_berr && sf_p3_bi_hit) dec_p3_replay = 1'b1;
      if ((dec_p3_sf_op == VH_AOP_ALLOC) && (!sf_p3_alloc_ok || (sf_p3_victim_valid && sf_p3_bi_full)))
        dec_p3_replay = 1'b1;
      if ((dec_p3_llt_op == VH_AOP_ALLOC) && !llt_p3_alloc_ok) dec_p3_replay = 1'b1;
      if (dec_p3_write_queue_valid && mem_p3_wq_full && !is_berr) dec_p3_replay = 1'b1;
      if ((dec_p3_llc_read_valid || dec_p3_llc_write_valid || (dec_p3_write_queue_valid && dec_p3_write_queue_from_llc)) && lld_p3_busy)
        dec_p3_replay = 1'b1;
      if (is_req && trk_p3_restore_wait) dec_p3_replay = 1'b1;
    end
    if (!op_valid || (fenced_pass && !fenced_write)) begin
      dec_p3_replay = 1'b0;
      dec_p3_park   = 1'b0;
    end
  end

  assign dec_p3_write = op_valid && !dec_p3_replay;

  // Unused lookup fields
  wire unused_ok = &{1'b0, sf_p3_way, op_sla, ent_p3_address[5:0], 1'b0};

endmodule
