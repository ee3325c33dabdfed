// Directory decision for a request's pass in P3.
// We pick the snoops, the data source and the tracker's next waits for each request class,
// and hand the SF and LLC changes to vh_dir_dec as intent. vh_dir_dec turns that intent into
// array commands, adds the victim write and decides the replay. CleanShared, MakeInvalid,
// WriteNoSnp and atomics are decided in vh_dir_io, which vh_dir_dec selects for them.
`include "vh_widths.vh"

module vh_dir_req (
    input wire [`VH_OPK_W-1:0] op_kind,

    // tracker view, registered at P2
    input wire [`VH_REQ_OPC_W-1:0] ent_p3_opcode,
    input wire [`VH_NODE_W-1:0] ent_p3_source,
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
    input wire [`VH_RESP_W-1:0] ent_p3_header_state,
    input wire [`VH_ERR_W-1:0] ent_p3_header_error,

    // lookups
    input wire sf_p3_hit,
    input wire [`VH_SF_STATE_W-1:0] sf_p3_state,
    input wire [`VH_CORE_W-1:0] sf_p3_owner,
    input wire [`VH_CORE_N-1:0] sf_p3_sharers,
    input wire sf_p3_unconfirmed,
    input wire llt_p3_hit,
    input wire llt_p3_dirty,
    input wire excl_p3_ok,
    input wire mem_p3_wq_match,
    input wire [`VH_CORE_N-1:0] snp_wbpend_nz,

    // array intent
    output wire req_p3_sf_write,
    output wire [`VH_SF_STATE_W-1:0] req_p3_sf_state,
    output wire [`VH_CORE_W-1:0] req_p3_sf_owner,
    output wire [`VH_CORE_N-1:0] req_p3_sf_sharers,
    output wire req_p3_llc_write,
    output wire req_p3_llc_write_dirty,
    output wire req_p3_llc_invalidate,
    output wire req_p3_llc_touch,

    // result
    output reg req_p3_snoop_valid,
    output reg [`VH_SNP_OPC_W-1:0] req_p3_snoop_opcode,
    output reg [`VH_CORE_N-1:0] req_p3_snoop_vector,
    output reg req_p3_llc_read_valid,
    output reg [`VH_DST_W-1:0] req_p3_llc_read_destination,
    output reg req_p3_write_queue_valid,
    output reg req_p3_write_queue_from_llc,
    output reg req_p3_write_queue_notify,
    output reg req_p3_memory_read_valid,
    output reg [`VH_DST_W-1:0] req_p3_memory_read_destination,
    output reg req_p3_excl_set,
    output reg req_p3_excl_clear,
    output reg req_p3_writeback_pending_decrement,
    output reg req_p3_header_valid,
    output reg [`VH_RESP_W-1:0] req_p3_header_state,
    output reg [`VH_ERR_W-1:0] req_p3_header_error,
    output reg req_p3_arm_snoop,
    output reg req_p3_arm_write,
    output wire [`VH_NODE_W-1:0] req_p3_arm_node,
    output reg req_p3_event_unlisted,
    output reg req_p3_perf_hit,
    output reg req_p3_perf_miss,

    // tracker update
    output reg [`VH_STEP_W-1:0] req_p3_step,
    output reg req_p3_pass,
    output reg req_p3_wait_snoop,
    output reg req_p3_wait_read,
    output reg req_p3_read_memory,
    output reg req_p3_read_buffer,
    output reg req_p3_wait_write,
    output reg req_p3_write_memory,
    output reg req_p3_wait_ack,
    output reg req_p3_wait_sent,
    output reg req_p3_atomic,
    output reg req_p3_comp_data,
    output reg req_p3_comp_data_source,
    output reg req_p3_comp_data_poison,
    output reg req_p3_response,
    output reg req_p3_response_end,
    output reg [`VH_RSP_OPC_W-1:0] req_p3_response_opcode,
    output reg [`VH_RESP_W-1:0] req_p3_response_state,
    output reg [`VH_ERR_W-1:0] req_p3_response_error,
    output reg req_p3_mark_forward,
    output reg req_p3_mark_read_unique,
    output reg [`VH_CORE_W-1:0] req_p3_snoop_target,

    // selection of vh_dir_io and the terms it shares
    output wire req_p3_io,
    output wire req_p3_owner_lost,
    output wire req_p3_data_home,
    output wire req_p3_data_ok
);

  // The shared include files define names for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  `include "vh_flit.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [VH_STEP_W-1:0] STEP_LOOKUP = 2'd0;
  localparam [VH_STEP_W-1:0] STEP_COMMIT = 2'd1;
  localparam [VH_STEP_W-1:0] STEP_FINAL = 2'd2;
  localparam [VH_STEP_W-1:0] STEP_REFETCH = 2'd3;

  // Requester and lookup terms
  wire           is_req = (op_kind == VH_OPK_REQ);
  wire           is_core = (ent_p3_source < VH_IO_BASE);
  wire    [ 4:0] requester_core = ent_p3_source[4:0];
  wire    [31:0] requester_bit = is_core ? (32'd1 << requester_core) : 32'd0;
  wire    [ 1:0] lookup_sf_state = sf_p3_hit ? sf_p3_state : VH_SF_I;
  wire    [31:0] lookup_sf_sharers = sf_p3_hit ? sf_p3_sharers : 32'd0;
  wire           has_owner = sf_p3_hit && ((sf_p3_state == VH_SF_U) || (sf_p3_state == VH_SF_O));
  wire           owner_is_requester = is_core && (sf_p3_owner == requester_core);
  wire           owner_other = has_owner && !owner_is_requester;
  wire    [31:0] owner_bit = 32'd1 << sf_p3_owner;
  wire    [31:0] others = lookup_sf_sharers & ~requester_bit;
  wire           owner_self;
  wire           requester_listed = |(lookup_sf_sharers & requester_bit);
  wire           llc_hit = llt_p3_hit;
  wire           llc_dirty = llt_p3_hit && llt_p3_dirty;
  wire    [31:0] target_bit = 32'd1 << ent_p3_snoop_target;
  wire           line_unconfirmed = sf_p3_hit && sf_p3_unconfirmed;

  // A core made owner while a write of the line is queued gets it dirty. If the write fails,
  // the restore yields to that core, and a clean copy could then be dropped silently.
  // Reads from memory are held behind the write instead.
  wire           owner_dirty_beside_write = mem_p3_wq_match;

  // An owner that answered neither its snoop nor with data may hold the only current copy.
  // Its line counts as promised home and missing, so the poisoned fill of the closed buffer
  // is what the request hands out or writes. Any other silent snoopee leaves home current.
  wire           owner_silent = (owner_other || owner_self) && |(ent_p3_keep_sharers & owner_bit);
  wire           owner_lost = ent_p3_snoop_lost && ent_p3_data_missing && owner_silent;
  wire           data_home = ent_p3_data_home || owner_lost;
  wire           data_ok = data_home && !ent_p3_data_missing;

  reg     [ 4:0] first_other;
  integer        k;
  always @* begin
    first_other = 5'd0;
    for (k = VH_CORE_N - 1; k >= 0; k = k - 1) if (others[k]) first_other = k[4:0];
  end

  // Opcode classes
  wire op_read = (ent_p3_opcode == VH_REQ_RD_SHARED) || (ent_p3_opcode == VH_REQ_EXCL_LOAD) ||
      (ent_p3_opcode == VH_REQ_PREFETCH);
  wire op_upgrade = (ent_p3_opcode == VH_REQ_UPGRADE) || (ent_p3_opcode == VH_REQ_EXCL_STORE);
  wire op_writeback = (ent_p3_opcode == VH_REQ_WB_DIRTY) || (ent_p3_opcode == VH_REQ_WB_CLEAN);
  wire op_write_no_snoop = (ent_p3_opcode == VH_REQ_WR_NOSNP_FULL) || (ent_p3_opcode == VH_REQ_WR_NOSNP_PTL);
  wire op_atomic = (ent_p3_opcode >= VH_REQ_ATOM_ADD) && (ent_p3_opcode <= VH_REQ_ATOM_UMAX);
  wire op_io = (ent_p3_opcode == VH_REQ_CLEAN_SHARED) || (ent_p3_opcode == VH_REQ_MAKE_INVALID) ||
      op_write_no_snoop || op_atomic;
  wire excl_store_fail = (ent_p3_opcode == VH_REQ_EXCL_STORE) && !excl_p3_ok && (ent_p3_step == STEP_LOOKUP);
  // An unconfirmed line may list the requester after a snoop took its copy, so its Upgrade
  // needs data like an unlisted one
  wire upgrade_as_read_unique = (ent_p3_step == STEP_LOOKUP) ?
      (!excl_store_fail && (!requester_listed || line_unconfirmed)) : ent_p3_mark_read_unique;
  wire op_read_unique = (ent_p3_opcode == VH_REQ_RD_UNIQUE) || (op_upgrade && upgrade_as_read_unique);
  // A converted Upgrade from the owner snoops the owner itself, since its dirty copy is the data
  assign owner_self = op_upgrade && op_read_unique && has_owner && owner_is_requester;
  wire [31:0] unique_vector = others | (owner_self ? requester_bit : 32'd0);
  wire [1:0] excl_error = ((ent_p3_opcode == VH_REQ_EXCL_LOAD) || (ent_p3_opcode == VH_REQ_EXCL_STORE)) ?
      VH_ERR_EXOK : VH_ERR_OK;

  // Writeback data that the timeout closed is written poisoned only for the listed owner's
  // dirty copy. Any other writer answered a snoop with wbpend and would have sent its data
  // with inval, or wrote back a clean copy, so home or the new owner still holds the line.
  wire writeback_owner_dirty = (ent_p3_opcode == VH_REQ_WB_DIRTY) && has_owner && owner_is_requester;
  wire writeback_dropped = ent_p3_data_invalid || (ent_p3_data_missing && !writeback_owner_dirty);

  // Array intent, turned into commands by vh_dir_dec
  reg sf_write;
  reg [1:0] sf_new_state;
  reg [4:0] sf_new_owner;
  reg [31:0] sf_new_sharers;
  reg llc_write;
  reg llc_write_dirty;
  reg llc_invalidate;
  reg llc_touch;
  reg supply;
  reg [2:0] supply_state_buffer;
  reg [2:0] supply_state_llc;
  reg [2:0] supply_state_memory;
  reg [31:0] kept;
  reg sole;
  reg writeback_owner_left;
  reg [4:0] forward_target;


  always @* begin
    req_p3_snoop_valid = 1'b0;
    req_p3_snoop_opcode = VH_SNP_UNIQUE;
    req_p3_snoop_vector = 32'd0;
    req_p3_llc_read_valid = 1'b0;
    req_p3_llc_read_destination = VH_DST_EGR;
    req_p3_write_queue_valid = 1'b0;
    req_p3_write_queue_from_llc = 1'b0;
    req_p3_write_queue_notify = 1'b0;
    req_p3_memory_read_valid = 1'b0;
    req_p3_memory_read_destination = VH_DST_EGR;
    req_p3_excl_set = 1'b0;
    req_p3_excl_clear = 1'b0;
    req_p3_writeback_pending_decrement = 1'b0;
    req_p3_header_valid = 1'b0;
    req_p3_header_state = VH_ST_I;
    req_p3_header_error = VH_ERR_OK;
    req_p3_arm_snoop = 1'b0;
    req_p3_arm_write = 1'b0;
    req_p3_event_unlisted = 1'b0;
    req_p3_perf_hit = 1'b0;
    req_p3_perf_miss = 1'b0;

    req_p3_step = ent_p3_step;
    req_p3_pass = 1'b0;
    req_p3_wait_snoop = 1'b0;
    req_p3_wait_read = 1'b0;
    req_p3_read_memory = 1'b0;
    req_p3_read_buffer = 1'b0;
    req_p3_wait_write = 1'b0;
    req_p3_write_memory = 1'b0;
    req_p3_wait_ack = 1'b0;
    req_p3_wait_sent = 1'b0;
    req_p3_atomic = 1'b0;
    req_p3_comp_data = 1'b0;
    req_p3_comp_data_source = 1'b0;
    req_p3_comp_data_poison = 1'b0;
    req_p3_response = 1'b0;
    req_p3_response_end = 1'b0;
    req_p3_response_opcode = VH_RSP_COMP;
    req_p3_response_state = VH_ST_I;
    req_p3_response_error = VH_ERR_OK;
    req_p3_mark_forward = ent_p3_mark_forward;
    req_p3_mark_read_unique = ent_p3_mark_read_unique;
    req_p3_snoop_target = ent_p3_snoop_target;

    sf_write = 1'b0;
    sf_new_state = VH_SF_I;
    sf_new_owner = 5'd0;
    sf_new_sharers = 32'd0;
    llc_write = 1'b0;
    llc_write_dirty = 1'b0;
    llc_invalidate = 1'b0;
    llc_touch = 1'b0;
    supply = 1'b0;
    supply_state_buffer = VH_ST_SC;
    supply_state_llc = VH_ST_SC;
    supply_state_memory = VH_ST_SC;
    kept = (lookup_sf_sharers & ~target_bit) | ent_p3_keep_sharers | requester_bit;
    sole = 1'b0;
    writeback_owner_left = has_owner && !owner_is_requester;
    forward_target = owner_other ? sf_p3_owner : first_other;

    // Request passes
    if (is_req) begin
      if (ent_p3_step == STEP_REFETCH) begin
        // Clean LLC line with an uncorrectable chunk: drop the way and read memory
        llc_invalidate = 1'b1;
        req_p3_memory_read_valid = 1'b1;
        req_p3_memory_read_destination = ent_p3_read_buffer ? VH_DST_BUF : VH_DST_EGR;
        req_p3_wait_read = 1'b1;
        req_p3_read_memory = 1'b1;
        req_p3_read_buffer = ent_p3_read_buffer;
        if (!ent_p3_read_buffer) begin
          req_p3_header_valid = 1'b1;
          req_p3_header_state = ent_p3_header_state;
          req_p3_header_error = ent_p3_header_error;
        end
        if (ent_p3_opcode == VH_REQ_WR_NOSNP_PTL) begin
          req_p3_pass = 1'b1;
          req_p3_step = STEP_FINAL;
        end
      end else if (op_read) begin
        if (ent_p3_step == STEP_LOOKUP) begin
          if (ent_p3_opcode == VH_REQ_EXCL_LOAD) req_p3_excl_set = 1'b1;
          if (owner_other || ((others != 32'd0) && !llc_hit)) begin
            req_p3_snoop_valid = 1'b1;
            req_p3_snoop_opcode = VH_SNP_SHARED_FWD;
            req_p3_snoop_vector = 32'd1 << forward_target;
            req_p3_arm_snoop = 1'b1;
            req_p3_wait_snoop = 1'b1;
            req_p3_wait_ack = 1'b1;
            req_p3_pass = 1'b1;
            req_p3_step = STEP_COMMIT;
            req_p3_mark_forward = 1'b1;
            req_p3_snoop_target = forward_target;
            sf_write = 1'b1;
            sf_new_state = lookup_sf_state;
            sf_new_owner = sf_p3_owner;
            sf_new_sharers = lookup_sf_sharers | requester_bit;
            llc_touch = 1'b1;
          end else if (llc_hit) begin
            req_p3_llc_read_valid = 1'b1;
            req_p3_wait_read = 1'b1;
            req_p3_wait_sent = 1'b1;
            req_p3_wait_ack = 1'b1;
            req_p3_header_valid = 1'b1;
            req_p3_header_state = VH_ST_SC;
            req_p3_header_error = excl_error;
            sf_write = 1'b1;
            sf_new_state = VH_SF_S;
            sf_new_sharers = lookup_sf_sharers | requester_bit;
            llc_touch = 1'b1;
          end else begin
            // A unique clean grant can be written silently, so every monitor on the line goes
            req_p3_excl_clear = 1'b1;
            req_p3_memory_read_valid = 1'b1;
            req_p3_wait_read = 1'b1;
            req_p3_read_memory = 1'b1;
            req_p3_wait_sent = 1'b1;
            req_p3_wait_ack = 1'b1;
            req_p3_header_valid = 1'b1;
            req_p3_header_state = VH_ST_UC;
            req_p3_header_error = excl_error;
            sf_write = 1'b1;
            sf_new_state = VH_SF_U;
            sf_new_owner = requester_core;
            sf_new_sharers = requester_bit;
          end
        end else begin
          // Commit after the forwarding snoop
          sf_write = 1'b1;
          sf_new_owner = ent_p3_owner;
          sf_new_sharers = kept;
          sf_new_state = (ent_p3_owner_valid && ent_p3_owner_dirty) ? VH_SF_O : VH_SF_S;
          // Dirty data is written even when the timeout closed some or all of it, the missing
          // chunks poisoned, because the snoopee gave up its copy and memory is older
          if ((data_home && ent_p3_passed_dirty) || owner_lost) begin
            llc_write = 1'b1;
            llc_write_dirty = 1'b1;
          end
          if (!ent_p3_forwarded) begin
            sole = ((kept & ~requester_bit) == 32'd0) && !ent_p3_owner_valid;
            supply = 1'b1;
            supply_state_memory = sole ? VH_ST_UC : VH_ST_SC;
            if (!data_home && !llc_hit && sole) begin
              sf_new_state = VH_SF_U;
              sf_new_owner = requester_core;
              // Same as a unique grant at lookup. The clear drops the requester's own monitor
              // too, so an ExclLoad sets it again in the same command.
              req_p3_excl_clear = 1'b1;
              req_p3_excl_set = (ent_p3_opcode == VH_REQ_EXCL_LOAD);
            end
          end
        end
      end else if (op_read_unique) begin
        if (ent_p3_step == STEP_LOOKUP) begin
          req_p3_excl_clear = 1'b1;
          req_p3_mark_read_unique = 1'b1;
          // A forwarded CompData cannot carry EXOK, so an ExclStore always gets its data here
          if (owner_other && (others == owner_bit) && (ent_p3_opcode != VH_REQ_EXCL_STORE)) begin
            req_p3_snoop_valid  = 1'b1;
            req_p3_snoop_opcode = VH_SNP_UNIQUE_FWD;
            req_p3_snoop_vector = owner_bit;
            req_p3_mark_forward = 1'b1;
            req_p3_snoop_target = sf_p3_owner;
          end else if (unique_vector != 32'd0) begin
            req_p3_snoop_valid  = 1'b1;
            req_p3_snoop_opcode = VH_SNP_UNIQUE;
            req_p3_snoop_vector = unique_vector;
            req_p3_mark_forward = 1'b0;
          end
          if (req_p3_snoop_valid) begin
            req_p3_arm_snoop = 1'b1;
            req_p3_wait_snoop = 1'b1;
            req_p3_wait_ack = 1'b1;
            req_p3_pass = 1'b1;
            req_p3_step = STEP_COMMIT;
            sf_write = 1'b1;
            sf_new_state = lookup_sf_state;
            sf_new_owner = sf_p3_owner;
            sf_new_sharers = lookup_sf_sharers | requester_bit;
          end else begin
            supply = 1'b1;
            req_p3_wait_ack = 1'b1;
            llc_invalidate = 1'b1;
            sf_write = 1'b1;
            sf_new_state = VH_SF_U;
            sf_new_owner = requester_core;
            sf_new_sharers = requester_bit;
          end
        end else begin
          sf_write = 1'b1;
          sf_new_state = VH_SF_U;
          sf_new_owner = requester_core;
          sf_new_sharers = requester_bit | ent_p3_keep_sharers;
          // A dirty LLC copy beside an owner is a failed write's poisoned line. A clean
          // forwarded copy could be dropped silently, so the LLC keeps that line until the
          // forward passes the line on dirty.
          llc_invalidate = !(ent_p3_mark_forward && ent_p3_forwarded && llc_dirty &&
              !ent_p3_passed_dirty);
          // A forwarded unique copy already carries any dirtiness, so data sent home is dropped
          supply = !(ent_p3_mark_forward && ent_p3_forwarded);
        end
        supply_state_buffer = (ent_p3_passed_dirty || owner_lost || owner_dirty_beside_write) ? VH_ST_UD : VH_ST_UC;
        supply_state_llc = (llc_dirty || owner_dirty_beside_write) ? VH_ST_UD : VH_ST_UC;
        supply_state_memory = VH_ST_UC;
      end else if (op_upgrade) begin
        if (excl_store_fail) begin
          req_p3_response = 1'b1;
          req_p3_response_state = requester_listed ? VH_ST_SC : VH_ST_I;
          req_p3_response_error = VH_ERR_EXFAIL;
          req_p3_wait_ack = 1'b1;
        end else if ((ent_p3_step == STEP_LOOKUP) && (others != 32'd0)) begin
          req_p3_excl_clear = 1'b1;
          req_p3_snoop_valid = 1'b1;
          req_p3_snoop_opcode = VH_SNP_MAKE_INVALID;
          req_p3_snoop_vector = others;
          req_p3_wait_snoop = 1'b1;
          req_p3_pass = 1'b1;
          req_p3_step = STEP_COMMIT;
          req_p3_mark_forward = 1'b0;
          req_p3_mark_read_unique = 1'b0;
        end else begin
          if (ent_p3_step == STEP_LOOKUP) req_p3_excl_clear = 1'b1;
          req_p3_response = 1'b1;
          // The requester's clean copy takes over any dirtiness of the line
          req_p3_response_state = (llc_dirty || (lookup_sf_state == VH_SF_O) || owner_dirty_beside_write) ?
              VH_ST_UD : VH_ST_UC;
          req_p3_response_error = excl_error;
          req_p3_wait_ack = 1'b1;
          llc_invalidate = 1'b1;
          sf_write = 1'b1;
          sf_new_state = VH_SF_U;
          sf_new_owner = requester_core;
          sf_new_sharers = requester_bit | ent_p3_keep_sharers;
        end
      end else if (op_writeback && (ent_p3_step == STEP_LOOKUP)) begin
        // The data is asked for only after the lookup, which parks a writeback whose line is
        // being back-invalidated: answering earlier would let the writer drop the line before
        // the back-invalidation snoop reaches it.
        req_p3_response = 1'b1;
        req_p3_response_opcode = VH_RSP_COMP_DBID;
        req_p3_arm_write = 1'b1;
        req_p3_pass = 1'b1;
        req_p3_step = STEP_COMMIT;
      end else if (op_writeback || (ent_p3_opcode == VH_REQ_EVICT)) begin
        if (ent_p3_opcode == VH_REQ_EVICT) req_p3_response = 1'b1;
        if (!requester_listed) begin
          if (is_core && snp_wbpend_nz[requester_core]) req_p3_writeback_pending_decrement = 1'b1;
          else req_p3_event_unlisted = 1'b1;
        end else begin
          // Owner data that never came was filled poisoned by the buffer and is written as usual
          sf_write = 1'b1;
          sf_new_sharers = lookup_sf_sharers & ~requester_bit;
          sf_new_owner = sf_p3_owner;
          // A kept node leaving does not change another owner's state
          sf_new_state = owner_is_requester ? VH_SF_S : lookup_sf_state;
          if (op_writeback && !writeback_dropped) begin
            if (ent_p3_opcode == VH_REQ_WB_DIRTY) begin
              llc_write = 1'b1;
              llc_write_dirty = 1'b1;
            end else if (!llc_hit && !writeback_owner_left) begin
              llc_write = 1'b1;
              llc_write_dirty = 1'b0;
            end else begin
              llc_touch = 1'b1;
            end
          end
        end
      end else if (ent_p3_opcode == VH_REQ_RD_NOSNP) begin
        supply_state_buffer = VH_ST_I;
        supply_state_llc = VH_ST_I;
        supply_state_memory = VH_ST_I;
        if ((ent_p3_step == STEP_LOOKUP) && owner_other) begin
          req_p3_snoop_valid = 1'b1;
          req_p3_snoop_opcode = VH_SNP_ONCE;
          req_p3_snoop_vector = owner_bit;
          req_p3_arm_snoop = 1'b1;
          req_p3_wait_snoop = 1'b1;
          req_p3_pass = 1'b1;
          req_p3_step = STEP_COMMIT;
          req_p3_snoop_target = sf_p3_owner;
        end else begin
          supply = 1'b1;
        end
      end else if (!op_io) begin
        // Ingress filters every other opcode; complete it so the tracker frees
        req_p3_response = 1'b1;
        req_p3_response_error = VH_ERR_DERR;
      end

      // Data to the requester from the buffer, the LLC or memory
      if (supply) begin
        req_p3_header_valid = 1'b1;
        req_p3_header_error = excl_error;
        req_p3_wait_sent = 1'b1;
        if (data_home) begin
          req_p3_header_state = supply_state_buffer;
          req_p3_comp_data = 1'b1;
          req_p3_comp_data_poison = ent_p3_data_missing;
        end else if (llc_hit) begin
          req_p3_header_state = supply_state_llc;
          req_p3_llc_read_valid = 1'b1;
          req_p3_wait_read = 1'b1;
          if (!llc_invalidate && !llc_write) llc_touch = 1'b1;
        end else begin
          req_p3_header_state = supply_state_memory;
          req_p3_memory_read_valid = 1'b1;
          req_p3_wait_read = 1'b1;
          req_p3_read_memory = 1'b1;
        end
      end

      if ((ent_p3_step == STEP_LOOKUP) && (op_read || op_read_unique || op_atomic ||
                                     (ent_p3_opcode == VH_REQ_RD_NOSNP))) begin
        req_p3_perf_hit  = llc_hit;
        req_p3_perf_miss = !llc_hit;
      end
    end
  end

  // Sender of snoop data home: the snooped core of a forwarding read, else the owner when it
  // is snooped. Only a dirty copy comes home, and only the owner can hold one.
  wire [VH_NODE_W-VH_CORE_W-1:0] node_high = {(VH_NODE_W - VH_CORE_W) {1'b0}};
  assign req_p3_arm_node = op_read ? {node_high, forward_target} :
      (owner_other || owner_self || (has_owner && !op_read_unique)) ? {node_high, sf_p3_owner} :
      VH_NODE_NONE;

  // A CleanShared never refetches and takes the last step for its recall
  assign req_p3_io = is_req && ((ent_p3_step != STEP_REFETCH) ||
      (ent_p3_opcode == VH_REQ_CLEAN_SHARED)) && op_io;
  assign req_p3_owner_lost = owner_lost;
  assign req_p3_data_home = data_home;
  assign req_p3_data_ok = data_ok;

  assign req_p3_sf_write = sf_write;
  assign req_p3_sf_state = sf_new_state;
  assign req_p3_sf_owner = sf_new_owner;
  assign req_p3_sf_sharers = sf_new_sharers;
  assign req_p3_llc_write = llc_write;
  assign req_p3_llc_write_dirty = llc_write_dirty;
  assign req_p3_llc_invalidate = llc_invalidate;
  assign req_p3_llc_touch = llc_touch;

endmodule
