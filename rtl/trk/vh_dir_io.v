// Directory decision for CleanShared, MakeInvalid, WriteNoSnp and atomics in P3.
// These requests clean, drop or write the line at home rather than hand a copy to a cache.
// vh_dir_dec takes our outputs for them in place of those of vh_dir_req, which decides every
// other request, ReadNoSnp included.
`include "vh_widths.vh"

module vh_dir_io (
    input wire [`VH_REQ_OPC_W-1:0] ent_p3_opcode,
    input wire [`VH_STEP_W-1:0] ent_p3_step,
    input wire [`VH_CORE_W-1:0] ent_p3_snoop_target,
    input wire [`VH_CORE_N-1:0] ent_p3_keep_sharers,
    input wire ent_p3_owner_valid,
    input wire [`VH_CORE_W-1:0] ent_p3_owner,
    input wire ent_p3_owner_dirty,
    input wire ent_p3_passed_dirty,
    input wire ent_p3_data_missing,
    input wire ent_p3_atomic_wrote,
    input wire sf_p3_hit,
    input wire [`VH_SF_STATE_W-1:0] sf_p3_state,
    input wire [`VH_CORE_W-1:0] sf_p3_owner,
    input wire [`VH_CORE_N-1:0] sf_p3_sharers,
    input wire llt_p3_hit,
    input wire llt_p3_dirty,

    // terms of vh_dir_req
    input wire owner_lost,
    input wire data_home,
    input wire data_ok,

    output reg io_p3_snoop_valid,
    output reg [`VH_SNP_OPC_W-1:0] io_p3_snoop_opcode,
    output reg [`VH_CORE_N-1:0] io_p3_snoop_vector,
    output reg [`VH_CORE_W-1:0] io_p3_snoop_target,
    output reg io_p3_arm_snoop,
    output reg io_p3_wait_snoop,
    output reg io_p3_excl_clear,
    output reg io_p3_llc_read_valid,
    output reg [`VH_DST_W-1:0] io_p3_llc_read_destination,
    output reg io_p3_memory_read_valid,
    output reg [`VH_DST_W-1:0] io_p3_memory_read_destination,
    output reg io_p3_write_queue_valid,
    output reg io_p3_write_queue_from_llc,
    output reg io_p3_write_queue_notify,
    output reg io_p3_header_valid,
    output reg io_p3_pass,
    output reg [`VH_STEP_W-1:0] io_p3_step,
    output reg io_p3_wait_read,
    output reg io_p3_read_memory,
    output reg io_p3_read_buffer,
    output reg io_p3_wait_write,
    output reg io_p3_write_memory,
    output reg io_p3_wait_sent,
    output reg io_p3_atomic,
    output reg io_p3_comp_data,
    output reg io_p3_comp_data_source,
    output reg io_p3_comp_data_poison,
    output reg io_p3_response,
    output reg io_p3_response_end,
    output reg [`VH_ERR_W-1:0] io_p3_response_error,
    output reg io_p3_sf_write,
    output reg [`VH_SF_STATE_W-1:0] io_p3_sf_state,
    output reg [`VH_CORE_W-1:0] io_p3_sf_owner,
    output reg [`VH_CORE_N-1:0] io_p3_sf_sharers,
    output reg io_p3_llc_write,
    output reg io_p3_llc_write_dirty,
    output reg io_p3_llc_invalidate,
    output reg io_p3_llc_touch
);

  // The shared include files define names for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  `include "vh_flit.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [VH_STEP_W-1:0] STEP_LOOKUP = 2'd0;
  localparam [VH_STEP_W-1:0] STEP_COMMIT = 2'd1;
  localparam [VH_STEP_W-1:0] STEP_FINAL = 2'd2;
  localparam [VH_STEP_W-1:0] STEP_RECALLED = 2'd3;

  wire [31:0] lookup_sf_sharers = sf_p3_hit ? sf_p3_sharers : 32'd0;
  wire has_owner = sf_p3_hit && ((sf_p3_state == VH_SF_U) || (sf_p3_state == VH_SF_O));
  wire [31:0] owner_bit = 32'd1 << sf_p3_owner;
  wire [31:0] target_bit = 32'd1 << ent_p3_snoop_target;
  wire llc_hit = llt_p3_hit;
  wire llc_dirty = llt_p3_hit && llt_p3_dirty;
  wire op_write_no_snoop = (ent_p3_opcode == VH_REQ_WR_NOSNP_FULL) || (ent_p3_opcode == VH_REQ_WR_NOSNP_PTL);
  wire op_atomic = (ent_p3_opcode >= VH_REQ_ATOM_ADD) && (ent_p3_opcode <= VH_REQ_ATOM_UMAX);

  // The owner that a CleanShared commit left in U, as the SF still names it
  wire clean_owner_listed = ent_p3_owner_valid && !ent_p3_owner_dirty && has_owner &&
      (sf_p3_state == VH_SF_U) && (sf_p3_owner == ent_p3_owner);

  wire recall_owner = clean_owner_listed && !ent_p3_data_missing;

  reg write_commit;
  reg atomic_source;

  always @* begin
    io_p3_snoop_valid = 1'b0;
    io_p3_snoop_opcode = VH_SNP_UNIQUE;
    io_p3_snoop_vector = 32'd0;
    io_p3_snoop_target = ent_p3_snoop_target;
    io_p3_arm_snoop = 1'b0;
    io_p3_wait_snoop = 1'b0;
    io_p3_excl_clear = 1'b0;
    io_p3_llc_read_valid = 1'b0;
    io_p3_llc_read_destination = VH_DST_EGR;
    io_p3_memory_read_valid = 1'b0;
    io_p3_memory_read_destination = VH_DST_EGR;
    io_p3_write_queue_valid = 1'b0;
    io_p3_write_queue_from_llc = 1'b0;
    io_p3_write_queue_notify = 1'b0;
    io_p3_header_valid = 1'b0;
    io_p3_pass = 1'b0;
    io_p3_step = ent_p3_step;
    io_p3_wait_read = 1'b0;
    io_p3_read_memory = 1'b0;
    io_p3_read_buffer = 1'b0;
    io_p3_wait_write = 1'b0;
    io_p3_write_memory = 1'b0;
    io_p3_wait_sent = 1'b0;
    io_p3_atomic = 1'b0;
    io_p3_comp_data = 1'b0;
    io_p3_comp_data_source = 1'b0;
    io_p3_comp_data_poison = 1'b0;
    io_p3_response = 1'b0;
    io_p3_response_end = 1'b0;
    io_p3_response_error = VH_ERR_OK;
    io_p3_sf_write = 1'b0;
    io_p3_sf_state = VH_SF_I;
    io_p3_sf_owner = 5'd0;
    io_p3_sf_sharers = 32'd0;
    io_p3_llc_write = 1'b0;
    io_p3_llc_write_dirty = 1'b0;
    io_p3_llc_invalidate = 1'b0;
    io_p3_llc_touch = 1'b0;
    write_commit = 1'b0;
    atomic_source = 1'b0;

    if (ent_p3_opcode == VH_REQ_CLEAN_SHARED) begin
      if (ent_p3_step == STEP_LOOKUP) begin
        if (has_owner) begin
          io_p3_snoop_valid = 1'b1;
          io_p3_snoop_opcode = VH_SNP_CLEAN_SHARED;
          io_p3_snoop_vector = owner_bit;
          io_p3_arm_snoop = 1'b1;
          io_p3_wait_snoop = 1'b1;
          io_p3_pass = 1'b1;
          io_p3_step = STEP_COMMIT;
          io_p3_snoop_target = sf_p3_owner;
        end else if (llc_dirty) begin
          io_p3_write_queue_valid = 1'b1;
          io_p3_write_queue_from_llc = 1'b1;
          io_p3_write_queue_notify = 1'b1;
          io_p3_wait_write = 1'b1;
          io_p3_write_memory = 1'b1;
          io_p3_llc_write = 1'b1;
          io_p3_llc_write_dirty = 1'b0;
          io_p3_response_end = 1'b1;
        end else begin
          io_p3_response = 1'b1;
        end
      end else if (ent_p3_step == STEP_FINAL) begin
        // The write of the owner's data failed, or the timeout closed its wait. The owner may
        // hold the only good copy clean and drop it silently, and the restore would yield to
        // it, so we take the line back.
        io_p3_response_error = VH_ERR_DERR;
        io_p3_response = !recall_owner;
        if (recall_owner) begin
          io_p3_snoop_valid = 1'b1;
          io_p3_snoop_opcode = VH_SNP_UNIQUE;
          io_p3_snoop_vector = owner_bit;
          io_p3_arm_snoop = 1'b1;
          io_p3_wait_snoop = 1'b1;
          io_p3_pass = 1'b1;
          io_p3_step = STEP_RECALLED;
          io_p3_snoop_target = sf_p3_owner;
        end else if (owner_lost || clean_owner_listed) begin
          // A silent owner still owes a SnpResp with our HTID, and an owner whose data the
          // timeout closed still owes SnpData with it, so neither can be recalled. A silent
          // owner may still hold the line unique, so it stays the owner. The poisoned line in
          // our buffer goes into the LLC dirty, and the restore yields to that copy. A later
          // reader snoops the owner first and falls back on the LLC.
          io_p3_llc_write = 1'b1;
          io_p3_llc_write_dirty = 1'b1;
        end
      end else if (ent_p3_step == STEP_RECALLED) begin
        // Data the owner wrote since goes into the LLC, and the restore then yields to it.
        // An owner that kept the line or never answered stays listed, but only as a sharer,
        // so that the restore puts the failed line back rather than yield to it.
        io_p3_sf_write = 1'b1;
        io_p3_sf_sharers = (lookup_sf_sharers & ~target_bit) | ent_p3_keep_sharers;
        io_p3_sf_owner = ent_p3_owner;
        io_p3_sf_state = VH_SF_S;
        io_p3_response = 1'b1;
        io_p3_response_error = VH_ERR_DERR;
        if (data_ok && ent_p3_passed_dirty) begin
          io_p3_llc_write = 1'b1;
          io_p3_llc_write_dirty = 1'b1;
        end
      end else begin
        // A silent owner stays the owner
        io_p3_sf_write   = !owner_lost;
        io_p3_sf_sharers = (lookup_sf_sharers & ~target_bit) | ent_p3_keep_sharers;
        io_p3_sf_owner   = ent_p3_owner;
        io_p3_sf_state   = ent_p3_owner_valid ? (ent_p3_owner_dirty ? VH_SF_O : VH_SF_U) : VH_SF_S;
        // Dirty data that came only in part is written all the same, with the beats closed
        // as missing poisoned, because the owner now holds the line clean. A silent owner's
        // line is written poisoned whole, because it may clean its copy and then drop it.
        // Any LLC copy is older than that line and is dropped, so that neither its eviction
        // nor a restore that yields to it brings the old line back.
        if (data_home && (ent_p3_passed_dirty || owner_lost)) begin
          io_p3_write_queue_valid = 1'b1;
          io_p3_write_queue_notify = 1'b1;
          io_p3_wait_write = 1'b1;
          io_p3_write_memory = 1'b1;
          io_p3_response_end = 1'b1;
          io_p3_llc_invalidate = llc_hit;
          if (ent_p3_data_missing) io_p3_response_error = VH_ERR_DERR;
        end else if (llc_dirty) begin
          // A failed write left the line dirty in the LLC beside this owner, and the owner
          // sent nothing newer, so the LLC copy goes to memory as with no owner
          io_p3_write_queue_valid = 1'b1;
          io_p3_write_queue_from_llc = 1'b1;
          io_p3_write_queue_notify = 1'b1;
          io_p3_wait_write = 1'b1;
          io_p3_write_memory = 1'b1;
          io_p3_llc_write = 1'b1;
          io_p3_llc_write_dirty = 1'b0;
          io_p3_response_end = 1'b1;
          if (data_home && ent_p3_data_missing) io_p3_response_error = VH_ERR_DERR;
        end else begin
          io_p3_response = 1'b1;
          if (data_home && ent_p3_data_missing) io_p3_response_error = VH_ERR_DERR;
        end
      end
    end else if (ent_p3_opcode == VH_REQ_MAKE_INVALID) begin
      if (ent_p3_step == STEP_LOOKUP) begin
        io_p3_excl_clear = 1'b1;
        io_p3_llc_invalidate = 1'b1;
        if (lookup_sf_sharers != 32'd0) begin
          io_p3_snoop_valid = 1'b1;
          io_p3_snoop_opcode = VH_SNP_MAKE_INVALID;
          io_p3_snoop_vector = lookup_sf_sharers;
          io_p3_wait_snoop = 1'b1;
          io_p3_pass = 1'b1;
          io_p3_step = STEP_COMMIT;
        end else begin
          io_p3_sf_write = 1'b1;
          io_p3_response = 1'b1;
        end
      end else begin
        io_p3_sf_write   = 1'b1;
        io_p3_sf_sharers = ent_p3_keep_sharers;
        io_p3_sf_state   = VH_SF_S;
        io_p3_response   = 1'b1;
      end
    end else if (op_write_no_snoop) begin
      if (ent_p3_step == STEP_LOOKUP) begin
        io_p3_excl_clear = 1'b1;
        if (lookup_sf_sharers != 32'd0) begin
          io_p3_snoop_valid = 1'b1;
          io_p3_snoop_opcode = VH_SNP_UNIQUE;
          io_p3_snoop_vector = lookup_sf_sharers;
          io_p3_arm_snoop = 1'b1;
          io_p3_wait_snoop = 1'b1;
          io_p3_pass = 1'b1;
          io_p3_step = STEP_COMMIT;
        end else begin
          write_commit = 1'b1;
        end
      end else if (ent_p3_step == STEP_COMMIT) begin
        write_commit = 1'b1;
      end else begin
        // Merged line goes back where it came from, with any fill closed by the timeout
        // poisoned
        if (llc_hit) begin
          io_p3_llc_write = 1'b1;
          io_p3_llc_write_dirty = 1'b1;
        end else begin
          io_p3_write_queue_valid = 1'b1;
          io_p3_write_queue_notify = 1'b1;
          io_p3_wait_write = 1'b1;
          io_p3_write_memory = 1'b1;
        end
      end
    end else if (op_atomic) begin
      if (ent_p3_step == STEP_LOOKUP) begin
        io_p3_header_valid = 1'b1;
        if (ent_p3_data_missing) begin
          io_p3_comp_data = 1'b1;
          io_p3_comp_data_source = 1'b1;
          io_p3_comp_data_poison = 1'b1;
          io_p3_wait_sent = 1'b1;
        end else begin
          io_p3_excl_clear = 1'b1;
          if (lookup_sf_sharers != 32'd0) begin
            io_p3_snoop_valid  = 1'b1;
            io_p3_snoop_opcode = VH_SNP_UNIQUE;
            io_p3_snoop_vector = lookup_sf_sharers;
            io_p3_wait_snoop   = 1'b1;
          end
          if (has_owner) begin
            // Dirty data may come home, so the line is read only after the answers
            io_p3_arm_snoop = 1'b1;
            io_p3_pass = 1'b1;
            io_p3_step = STEP_COMMIT;
          end else begin
            atomic_source = 1'b1;
          end
        end
      end else if (ent_p3_step == STEP_COMMIT) begin
        if (data_ok) begin
          io_p3_atomic = 1'b1;
        end else if (data_home) begin
          io_p3_comp_data = 1'b1;
          io_p3_comp_data_source = 1'b1;
          io_p3_comp_data_poison = 1'b1;
          io_p3_wait_sent = 1'b1;
          io_p3_pass = 1'b1;
          io_p3_step = STEP_FINAL;
        end else begin
          atomic_source = 1'b1;
        end
      end else begin
        io_p3_sf_write   = 1'b1;
        io_p3_sf_sharers = ent_p3_keep_sharers;
        io_p3_sf_state   = VH_SF_S;
        if (ent_p3_atomic_wrote || (data_home && ent_p3_passed_dirty) || owner_lost) begin
          io_p3_llc_write = 1'b1;
          io_p3_llc_write_dirty = 1'b1;
        end
      end
    end

    // Write to an I/O target after any invalidation
    if (write_commit) begin
      io_p3_sf_write   = 1'b1;
      io_p3_sf_sharers = ent_p3_keep_sharers;
      io_p3_sf_state   = VH_SF_S;
      // Dirty data home, even filled poisoned after a timeout, covers every unwritten byte
      if ((ent_p3_opcode == VH_REQ_WR_NOSNP_FULL) || data_home) begin
        if (llc_hit) begin
          io_p3_llc_write = 1'b1;
          io_p3_llc_write_dirty = 1'b1;
        end else begin
          io_p3_write_queue_valid = 1'b1;
          io_p3_write_queue_notify = 1'b1;
          io_p3_wait_write = 1'b1;
          io_p3_write_memory = 1'b1;
        end
      end else begin
        // Partial write: fill the unwritten bytes first, then write the whole line
        if (llc_hit) begin
          io_p3_llc_read_valid = 1'b1;
          io_p3_llc_read_destination = VH_DST_BUF;
          io_p3_wait_read = 1'b1;
          io_p3_read_buffer = 1'b1;
          io_p3_llc_touch = 1'b1;
        end else begin
          io_p3_memory_read_valid = 1'b1;
          io_p3_memory_read_destination = VH_DST_BUF;
          io_p3_wait_read = 1'b1;
          io_p3_read_memory = 1'b1;
          io_p3_read_buffer = 1'b1;
        end
        io_p3_pass = 1'b1;
        io_p3_step = STEP_FINAL;
      end
    end

    // Line read into the buffer for the ALU
    if (atomic_source) begin
      if (llc_hit) begin
        io_p3_llc_read_valid = 1'b1;
        io_p3_llc_read_destination = VH_DST_BUF;
        io_p3_llc_touch = 1'b1;
      end else begin
        io_p3_memory_read_valid = 1'b1;
        io_p3_memory_read_destination = VH_DST_BUF;
        io_p3_read_memory = 1'b1;
      end
      io_p3_wait_read = 1'b1;
      io_p3_read_buffer = 1'b1;
      io_p3_atomic = 1'b1;
    end
  end

endmodule
