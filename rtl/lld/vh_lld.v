// The LLC data array has four one-port banks picked by set[1:0], each holding one 292-bit beat
// per address with every 64-bit chunk and its poison bit under one SECDED code. P4 commands go
// into per-bank queues that keep their order, and one scheduler starts at most one read beat
// per cycle onto the shared return bus. Both beats of a line are checked before beat 0 is
// sent, so a clean line with an uncorrectable chunk can be dropped and refetched. The scrub
// engine reads the ways of one set in cycles that no demand access wants, and a scrub access
// that has waited SCRUB_WAIT cycles takes a bank cycle from the demand reads.
`include "vh_widths.vh"

module vh_lld #(
    parameter SET_W = 10
) (
    input wire clk,
    input wire rst_n,

    // P4 commands
    input wire                     dir_p4_lld_rd_valid,
    input wire [        SET_W-1:0] dir_p4_lld_rd_set,
    input wire [    `VH_WAY_W-1:0] dir_p4_lld_rd_way,
    input wire [    `VH_TRK_W-1:0] dir_p4_lld_rd_trk,
    input wire [    `VH_DST_W-1:0] dir_p4_lld_rd_dst,
    input wire                     dir_p4_lld_rd_dirty,
    input wire                     dir_p4_lld_wr_valid,
    input wire [        SET_W-1:0] dir_p4_lld_wr_set,
    input wire [    `VH_WAY_W-1:0] dir_p4_lld_wr_way,
    input wire [    `VH_BUF_W-1:0] dir_p4_lld_wr_buf,
    input wire                     dir_p4_lld_wr_wq,
    input wire                     dir_p4_wq_valid,
    // Only the way reads of the write queue matter here, and mem keeps the rest
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [   `VH_LINE_W-1:0] dir_p4_wq_line,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                     dir_p4_wq_src_llc,
    input wire [        SET_W-1:0] dir_p4_wq_set,
    input wire [    `VH_WAY_W-1:0] dir_p4_wq_way,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [    `VH_BUF_W-1:0] dir_p4_wq_buf,
    input wire                     dir_p4_wq_notify,
    input wire [    `VH_TRK_W-1:0] dir_p4_wq_trk,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`VH_WQ_SLOT_W-1:0] mem_wq_slot_next,

    // Scrub pass from the tag stage
    input wire                 llt_lld_scrub_valid,
    input wire [    SET_W-1:0] llt_lld_scrub_set,
    input wire [`VH_WAY_N-1:0] llt_lld_scrub_ways,
    input wire [`VH_WAY_N-1:0] llt_lld_scrub_dirty,

    // Fill sources
    input wire                  dbuf_lld_rd_ready,
    input wire [`VH_BEAT_W-1:0] dbuf_rd_data,
    // A fill always writes the whole line, so the buffer strobes are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [  `VH_BE_W-1:0] dbuf_rd_be,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [ `VH_PSN_W-1:0] dbuf_rd_poison,
    // Return timing is fixed at two cycles, so the valid flags are only checked by assertions
    /* verilator lint_off UNUSEDSIGNAL */
    input wire                  dbuf_lld_rd_rvalid,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                  cmp_lld_book_ready,
    input wire                  dbuf_lld_hold,
    input wire                  mem_lld_rd_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire                  mem_lld_rd_rvalid,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`VH_BEAT_W-1:0] mem_lld_rd_data,
    input wire [ `VH_PSN_W-1:0] mem_lld_rd_poison,

    output reg lld_p3_busy,

    // Return bus and reports
    output wire                  lld_rtn_valid,
    output wire [ `VH_DST_W-1:0] lld_rtn_dst,
    output wire [ `VH_BUF_W-1:0] lld_rtn_idx,
    output wire                  lld_rtn_beat,
    output wire                  lld_rtn_last,
    output wire [`VH_BEAT_W-1:0] lld_rtn_data,
    output wire [ `VH_PSN_W-1:0] lld_rtn_poison,
    output wire                  lld_cmp_book_valid,
    output wire                  lld_cmp_unbook_valid,
    output wire                  lld_trk_rd_done_valid,
    output wire [ `VH_TRK_W-1:0] lld_trk_rd_done_trk,
    output wire                  lld_trk_rd_done_refetch,
    output wire                  lld_wr_done_valid,
    output wire [ `VH_BUF_W-1:0] lld_wr_done_buf,

    // Fill reads
    output wire                     lld_dbuf_rd_valid,
    output wire [    `VH_BUF_W-1:0] lld_dbuf_rd_buf,
    output wire                     lld_dbuf_rd_beat,
    output wire                     lld_mem_rd_valid,
    output wire [`VH_WQ_SLOT_W-1:0] lld_mem_rd_slot,
    output wire                     lld_mem_rd_beat,

    // RAS
    output wire                     lld_ev_valid,
    output wire [     `VH_EV_W-1:0] lld_ev_class,
    output wire [     `VH_PA_W-1:0] lld_ev_addr,
    output wire [   `VH_NODE_W-1:0] lld_ev_node,
    output wire [`VH_EV_INFO_W-1:0] lld_ev_info,
    output wire [     `VH_EV_N-1:0] lld_ev_cnt,
    output wire                     lld_ras_scrub_done,
    output wire [    `VH_WAY_N-1:0] lld_ras_scrub_drop
);

  // Shared definitions, not all of them are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  `include "vh_flit.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BANK_N = 4;
  localparam BANK_W = 2;
  // Row inside a bank is {set >> 2, way} and the beat is the lowest address bit
  localparam ROW_W = SET_W - BANK_W + VH_WAY_W;
  localparam ADDR_W = ROW_W + 1;
  localparam BANK_DEPTH = 1 << ADDR_W;

  // Queue entry {fill, row, dst, idx, flag}, where flag is a read's dirty bit or a fill's
  // write-queue source
  localparam Q_DEPTH = 16;
  localparam Q_AW = 4;
  localparam QE_W = 1 + ROW_W + VH_DST_W + VH_BUF_W + 1;
  localparam QE_FLAG = 0;
  localparam QE_IDX_LSB = 1;
  localparam QE_DST_LSB = QE_IDX_LSB + VH_BUF_W;
  localparam QE_ROW_LSB = QE_DST_LSB + VH_DST_W;
  localparam QE_FILL = QE_ROW_LSB + ROW_W;
  // Two P4 ops of up to three commands each can land before a replay takes effect
  localparam [Q_AW:0] Q_BUSY_AT = Q_DEPTH - 6;

  // P4 commands as queue entries
  wire [BANK_W-1:0] rd_bank = dir_p4_lld_rd_set[BANK_W-1:0];
  wire [BANK_W-1:0] vr_bank = dir_p4_wq_set[BANK_W-1:0];
  wire [BANK_W-1:0] wr_bank = dir_p4_lld_wr_set[BANK_W-1:0];
  wire vr_valid = dir_p4_wq_valid && dir_p4_wq_src_llc;

  wire [QE_W-1:0] rd_entry = {
    1'b0,
    dir_p4_lld_rd_set[SET_W-1:BANK_W],
    dir_p4_lld_rd_way,
    dir_p4_lld_rd_dst,
    1'b0,
    dir_p4_lld_rd_trk,
    dir_p4_lld_rd_dirty
  };
  // A victim read for the write queue is always handled as dirty, so a bad chunk is poisoned
  wire [QE_W-1:0] vr_entry = {
    1'b0, dir_p4_wq_set[SET_W-1:BANK_W], dir_p4_wq_way, VH_DST_WQ, 2'b00, mem_wq_slot_next, 1'b1
  };
  wire [QE_W-1:0] wr_entry = {
    1'b1,
    dir_p4_lld_wr_set[SET_W-1:BANK_W],
    dir_p4_lld_wr_way,
    VH_DST_BUF,
    dir_p4_lld_wr_buf,
    dir_p4_lld_wr_wq
  };

  // Bank queues
  reg [QE_W-1:0] q_mem[0:BANK_N*Q_DEPTH-1];
  reg [Q_AW-1:0] q_wptr[0:BANK_N-1];
  reg [Q_AW-1:0] q_rptr[0:BANK_N-1];
  reg [Q_AW:0] q_count[0:BANK_N-1];
  reg [BANK_N-1:0] q_push_rd;
  reg [BANK_N-1:0] q_push_vr;
  reg [BANK_N-1:0] q_push_wr;
  reg [BANK_N-1:0] q_pop;
  reg [QE_W-1:0] q_head[0:BANK_N-1];
  reg [BANK_N-1:0] q_nonempty;

  // Read scheduler and pipeline state
  wire bypass_start;
  wire queue_start;
  wire [BANK_W-1:0] queue_pick;
  reg rd1_valid;
  reg [BANK_W-1:0] rd1_bank;
  reg [ROW_W-1:0] rd1_row;

  // Fill writes
  wire fill_write_valid;
  wire [BANK_W-1:0] fill_write_bank;
  wire [ADDR_W-1:0] fill_write_addr;
  wire [VH_BEAT_CW-1:0] fill_write_data;
  wire fill_write_last;

  always @* begin : bank_heads
    integer b;
    for (b = 0; b < BANK_N; b = b + 1) begin
      q_head[b] = q_mem[{b[BANK_W-1:0], q_rptr[b]}];
      q_nonempty[b] = (q_count[b] != {(Q_AW + 1) {1'b0}});
      q_push_rd[b] = dir_p4_lld_rd_valid && (rd_bank == b[BANK_W-1:0]) && !bypass_start;
      q_push_vr[b] = vr_valid && (vr_bank == b[BANK_W-1:0]);
      q_push_wr[b] = dir_p4_lld_wr_valid && (wr_bank == b[BANK_W-1:0]);
      q_pop[b] = (queue_start && (queue_pick == b[BANK_W-1:0]))
          || (fill_write_valid && fill_write_last && (fill_write_bank == b[BANK_W-1:0]));
    end
  end

  // Same-cycle order inside a bank: read, then victim read, then fill
  reg [Q_AW:0] q_count_next[0:BANK_N-1];
  reg [Q_AW:0] q_count_max;
  always @* begin : count_next
    integer b;
    q_count_max = {(Q_AW + 1) {1'b0}};
    for (b = 0; b < BANK_N; b = b + 1) begin
      q_count_next[b] = q_count[b] + {{Q_AW{1'b0}}, q_push_rd[b]} + {{Q_AW{1'b0}}, q_push_vr[b]}
          + {{Q_AW{1'b0}}, q_push_wr[b]} - {{Q_AW{1'b0}}, q_pop[b]};
      if (q_count_next[b] > q_count_max) q_count_max = q_count_next[b];
    end
  end

  always @(posedge clk or negedge rst_n) begin : queue_regs
    integer b;
    if (!rst_n) begin
      for (b = 0; b < BANK_N; b = b + 1) begin
        q_wptr[b]  <= {Q_AW{1'b0}};
        q_rptr[b]  <= {Q_AW{1'b0}};
        q_count[b] <= {(Q_AW + 1) {1'b0}};
      end
      lld_p3_busy <= 1'b0;
    end else begin
      for (b = 0; b < BANK_N; b = b + 1) begin
        q_wptr[b] <= q_wptr[b] + {{(Q_AW - 1) {1'b0}}, q_push_rd[b]}
            + {{(Q_AW - 1) {1'b0}}, q_push_vr[b]} + {{(Q_AW - 1) {1'b0}}, q_push_wr[b]};
        if (q_pop[b]) q_rptr[b] <= q_rptr[b] + 1'b1;
        q_count[b] <= q_count_next[b];
      end
      lld_p3_busy <= (q_count_max > Q_BUSY_AT);
    end
  end

  reg [Q_AW-1:0] q_slot_vr[0:BANK_N-1];
  reg [Q_AW-1:0] q_slot_wr[0:BANK_N-1];
  always @* begin : push_slots
    integer b;
    for (b = 0; b < BANK_N; b = b + 1) begin
      q_slot_vr[b] = q_wptr[b] + {{(Q_AW - 1) {1'b0}}, q_push_rd[b]};
      q_slot_wr[b] = q_slot_vr[b] + {{(Q_AW - 1) {1'b0}}, q_push_vr[b]};
    end
  end

  always @(posedge clk) begin : queue_writes
    integer b;
    for (b = 0; b < BANK_N; b = b + 1) begin
      if (q_push_rd[b]) q_mem[{b[BANK_W-1:0], q_wptr[b]}] <= rd_entry;
      if (q_push_vr[b]) q_mem[{b[BANK_W-1:0], q_slot_vr[b]}] <= vr_entry;
      if (q_push_wr[b]) q_mem[{b[BANK_W-1:0], q_slot_wr[b]}] <= wr_entry;
    end
  end

  // Scrub share
  // A scrub beat read or scrub write-back that has waited SCRUB_WAIT cycles gets the next cycle
  // in which neither beat 1 of a demand read nor a fill write uses the pipeline or its bank. No
  // demand read starts in that cycle, and no new fill of that bank is fetched until then.
  localparam [4:0] SCRUB_WAIT = 5'd8;
  wire scrub_rd_valid;
  wire [BANK_W-1:0] scrub_rd_bank;
  wire scrub_rtn_busy;
  wire scrub_fix_valid;
  wire [BANK_W-1:0] scrub_fix_bank;
  wire scrub_start;
  wire scrub_fix_issue;
  reg [4:0] scrub_wait;

  wire scrub_rd_ready = scrub_rd_valid && !scrub_rtn_busy && !scrub_fix_valid;
  wire scrub_want = scrub_rd_ready || scrub_fix_valid;
  wire [BANK_W-1:0] scrub_bank = scrub_fix_valid ? scrub_fix_bank : scrub_rd_bank;
  wire scrub_due = scrub_want && (scrub_wait == SCRUB_WAIT);
  wire scrub_slot = scrub_due && !rd1_valid && !(fill_write_valid && (fill_write_bank == scrub_bank));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) scrub_wait <= 5'd0;
    else if (!scrub_want || scrub_start || scrub_fix_issue) scrub_wait <= 5'd0;
    else if (scrub_wait != SCRUB_WAIT) scrub_wait <= scrub_wait + 1'b1;
  end

  // Read start choice
  // A line read holds the return bus for two cycles, so no read starts while beat 1 of the
  // previous one is read. No read starts either while a demand write-back waits, so that the
  // beats in flight always find room in the write-back queue. A read into a line buffer also
  // waits while the line buffers hold it off for a memory return or ALU write.
  wire fix_hold;
  wire start_free = !rd1_valid && !scrub_slot && !fix_hold;
  reg [BANK_N-1:0] head_read_ok;
  always @* begin : read_ready
    integer b;
    for (b = 0; b < BANK_N; b = b + 1) begin
      head_read_ok[b] = q_nonempty[b] && !q_head[b][QE_FILL] && (
          (q_head[b][QE_DST_LSB+:VH_DST_W] == VH_DST_EGR) ? cmp_lld_book_ready :
          (q_head[b][QE_DST_LSB+:VH_DST_W] != VH_DST_BUF) || !dbuf_lld_hold);
    end
  end

  // The arbiter's one-hot grant is not needed, only its index
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BANK_N-1:0] read_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  wire read_any;
  vh_rr_arb #(
      .N(BANK_N)
  ) u_read_arb (
      .clk(clk),
      .rst_n(rst_n),
      .arb_req(head_read_ok),
      .arb_take(start_free),
      .arb_gnt(read_gnt),
      .arb_gnt_idx(queue_pick),
      .arb_any(read_any)
  );

  assign queue_start = start_free && read_any;

  // An idle bank takes the P4 read straight from the pipeline register, a cycle ahead of the
  // queue, which pays for the cycle spent checking both beats.
  assign bypass_start = start_free && !read_any && dir_p4_lld_rd_valid && !q_nonempty[rd_bank]
      && ((dir_p4_lld_rd_dst == VH_DST_EGR) ? cmp_lld_book_ready :
          (dir_p4_lld_rd_dst != VH_DST_BUF) || !dbuf_lld_hold);

  wire start_valid = queue_start || bypass_start;
  wire [QE_W-1:0] start_entry = queue_start ? q_head[queue_pick] : rd_entry;
  wire [BANK_W-1:0] start_bank = queue_start ? queue_pick : rd_bank;
  wire [ROW_W-1:0] start_row = start_entry[QE_ROW_LSB+:ROW_W];

  wire [VH_DST_W-1:0] start_dst = start_entry[QE_DST_LSB+:VH_DST_W];
  assign lld_cmp_book_valid = start_valid && (start_dst == VH_DST_EGR);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd1_valid <= 1'b0;
    else rd1_valid <= start_valid;
  end

  always @(posedge clk) begin
    if (start_valid) begin
      rd1_bank <= start_bank;
      rd1_row  <= start_row;
    end
  end

  // Fill engine
  reg [BANK_N-1:0] fill_head_ready;
  reg [BANK_N*ROW_W-1:0] fill_head_row;
  reg [BANK_N-1:0] fill_head_wq;
  reg [BANK_N*VH_BUF_W-1:0] fill_head_buf;
  always @* begin : fill_heads
    integer b;
    for (b = 0; b < BANK_N; b = b + 1) begin
      fill_head_ready[b] = q_nonempty[b] && q_head[b][QE_FILL]
          && !(scrub_due && (scrub_bank == b[BANK_W-1:0]));
      fill_head_row[b*ROW_W+:ROW_W] = q_head[b][QE_ROW_LSB+:ROW_W];
      fill_head_wq[b] = q_head[b][QE_FLAG];
      fill_head_buf[b*VH_BUF_W+:VH_BUF_W] = q_head[b][QE_IDX_LSB+:VH_BUF_W];
    end
  end

  vh_lld_fill #(
      .SET_W(SET_W)
  ) u_fill (
      .clk(clk),
      .rst_n(rst_n),
      .fill_head_ready(fill_head_ready),
      .fill_head_row(fill_head_row),
      .fill_head_wq(fill_head_wq),
      .fill_head_buf(fill_head_buf),
      .dbuf_lld_rd_ready(dbuf_lld_rd_ready),
      .dbuf_rd_data(dbuf_rd_data),
      .dbuf_rd_poison(dbuf_rd_poison),
      .mem_lld_rd_ready(mem_lld_rd_ready),
      .mem_lld_rd_data(mem_lld_rd_data),
      .mem_lld_rd_poison(mem_lld_rd_poison),
      .lld_dbuf_rd_valid(lld_dbuf_rd_valid),
      .lld_dbuf_rd_buf(lld_dbuf_rd_buf),
      .lld_dbuf_rd_beat(lld_dbuf_rd_beat),
      .lld_mem_rd_valid(lld_mem_rd_valid),
      .lld_mem_rd_slot(lld_mem_rd_slot),
      .lld_mem_rd_beat(lld_mem_rd_beat),
      .fill_write_valid(fill_write_valid),
      .fill_write_bank(fill_write_bank),
      .fill_write_addr(fill_write_addr),
      .fill_write_data(fill_write_data),
      .fill_write_last(fill_write_last),
      .lld_wr_done_valid(lld_wr_done_valid),
      .lld_wr_done_buf(lld_wr_done_buf)
  );

  // Correction write-back register, in the read-return path
  wire fix_valid;
  wire [BANK_W-1:0] fix_bank;
  wire [ADDR_W-1:0] fix_addr;
  wire [VH_BEAT_CW-1:0] fix_data;

  // Scrub beat reads
  // Before its wait runs out, a scrub beat takes the start slot only when no demand read starts
  // and no demand read or fill is queued for its bank. One scrub beat at a time is in the read
  // stages or waits for its write-back.
  wire [ROW_W-1:0] scrub_rd_row;
  wire scrub_rd_beat;
  wire scrub_rd_dirty;
  wire [ADDR_W-1:0] scrub_fix_addr;
  wire [VH_BEAT_CW-1:0] scrub_fix_data;
  assign scrub_start = scrub_rd_ready && !start_valid && !rd1_valid
      && (scrub_slot || !q_nonempty[scrub_rd_bank]);
  wire scrub_rtn_lost_valid;
  wire [VH_WAY_W-1:0] scrub_rtn_lost_way;
  wire [VH_WAY_N-1:0] scrub_written;

  vh_lld_scrub #(
      .SET_W(SET_W)
  ) u_scrub (
      .clk(clk),
      .rst_n(rst_n),
      .llt_lld_scrub_valid(llt_lld_scrub_valid),
      .llt_lld_scrub_set(llt_lld_scrub_set),
      .llt_lld_scrub_ways(llt_lld_scrub_ways),
      .llt_lld_scrub_dirty(llt_lld_scrub_dirty),
      .dir_p4_lld_wr_valid(dir_p4_lld_wr_valid),
      .dir_p4_lld_wr_set(dir_p4_lld_wr_set),
      .dir_p4_lld_wr_way(dir_p4_lld_wr_way),
      .scrub_rd_valid(scrub_rd_valid),
      .scrub_rd_bank(scrub_rd_bank),
      .scrub_rd_row(scrub_rd_row),
      .scrub_rd_beat(scrub_rd_beat),
      .scrub_rd_dirty(scrub_rd_dirty),
      .scrub_rd_start(scrub_start),
      .scrub_rtn_busy(scrub_rtn_busy),
      .scrub_rtn_lost_valid(scrub_rtn_lost_valid),
      .scrub_rtn_lost_way(scrub_rtn_lost_way),
      .scrub_fix_valid(scrub_fix_valid),
      .scrub_written(scrub_written),
      .lld_ras_scrub_done(lld_ras_scrub_done),
      .lld_ras_scrub_drop(lld_ras_scrub_drop)
  );

  // Correction write-back
  // A beat with a corrected error and no uncorrectable chunk is written back to its bank in a
  // cycle that no read or fill uses. The write-back is dropped if a fill writes the same row
  // after the read, because the fill holds newer data.
  reg [BANK_N-1:0] bank_busy;

  always @* begin : busy_banks
    integer b;
    for (b = 0; b < BANK_N; b = b + 1) begin
      bank_busy[b] = (start_valid && (start_bank == b[BANK_W-1:0]))
          || (rd1_valid && (rd1_bank == b[BANK_W-1:0]))
          || (scrub_start && (scrub_rd_bank == b[BANK_W-1:0]))
          || (fill_write_valid && (fill_write_bank == b[BANK_W-1:0]));
    end
  end

  wire fix_issue = fix_valid && !bank_busy[fix_bank] && !(scrub_slot && (fix_bank == scrub_bank));
  assign scrub_fix_issue = scrub_fix_valid && !bank_busy[scrub_fix_bank]
      && !(fix_issue && (fix_bank == scrub_fix_bank));

  // Banks
  // The RAM wrapper registers each port after its mux (PORT_REG), so that flops drive the
  // macro pins. Every bank access takes one cycle more.
  wire [BANK_N*VH_BEAT_CW-1:0] bank_rdata;

  // At most one of read start, beat 1 read, scrub read, fill write and write-back touches a
  // bank in a cycle.
  genvar gb;
  generate
    for (gb = 0; gb < BANK_N; gb = gb + 1) begin : g_bank
      wire do_start = start_valid && (start_bank == gb);
      wire do_beat1 = rd1_valid && (rd1_bank == gb);
      wire do_write = fill_write_valid && (fill_write_bank == gb);
      wire do_scrub = scrub_start && (scrub_rd_bank == gb);
      wire do_fix = fix_issue && (fix_bank == gb);
      wire do_scrub_fix = scrub_fix_issue && (scrub_fix_bank == gb);
      wire [ADDR_W-1:0] addr = do_write ? fill_write_addr :
          do_start ? {start_row, 1'b0} : do_beat1 ? {rd1_row, 1'b1} :
          do_scrub ? {scrub_rd_row, scrub_rd_beat} : do_fix ? fix_addr : scrub_fix_addr;

      vh_ram_1p #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(VH_BEAT_CW),
          .PORT_REG(1)
      ) u_ram (
          .clk(clk),
          .rst_n(rst_n),
          .ram_en(do_start || do_beat1 || do_scrub || do_write || do_fix || do_scrub_fix),
          .ram_we(do_write || do_fix || do_scrub_fix),
          .ram_addr(addr),
          .ram_wdata(do_write ? fill_write_data : do_fix ? fix_data : scrub_fix_data),
          .ram_rdata(bank_rdata[gb*VH_BEAT_CW+:VH_BEAT_CW])
      );
    end
  endgenerate

  // Read return
  vh_lld_rtn #(
      .SET_W(SET_W)
  ) u_rtn (
      .clk(clk),
      .rst_n(rst_n),
      .rd_start_valid(start_valid),
      .rd_start_bank(start_bank),
      .rd_start_row(start_row),
      .rd_start_dst(start_dst),
      .rd_start_idx(start_entry[QE_IDX_LSB+:VH_BUF_W]),
      .rd_start_dirty(start_entry[QE_FLAG]),
      .rd_beat1_valid(rd1_valid),
      .rd_scrub_valid(scrub_start),
      .rd_scrub_bank(scrub_rd_bank),
      .rd_scrub_row(scrub_rd_row),
      .rd_scrub_beat(scrub_rd_beat),
      .rd_scrub_dirty(scrub_rd_dirty),
      .scrub_written(scrub_written),
      .scrub_rtn_busy(scrub_rtn_busy),
      .scrub_rtn_lost_valid(scrub_rtn_lost_valid),
      .scrub_rtn_lost_way(scrub_rtn_lost_way),
      .bank_rdata(bank_rdata),
      .fill_write_valid(fill_write_valid),
      .fill_write_bank(fill_write_bank),
      .fill_write_addr(fill_write_addr),
      .fix_issue(fix_issue),
      .fix_valid(fix_valid),
      .fix_bank(fix_bank),
      .fix_addr(fix_addr),
      .fix_data(fix_data),
      .fix_hold(fix_hold),
      .scrub_fix_issue(scrub_fix_issue),
      .scrub_fix_valid(scrub_fix_valid),
      .scrub_fix_bank(scrub_fix_bank),
      .scrub_fix_addr(scrub_fix_addr),
      .scrub_fix_data(scrub_fix_data),
      .lld_rtn_valid(lld_rtn_valid),
      .lld_rtn_dst(lld_rtn_dst),
      .lld_rtn_idx(lld_rtn_idx),
      .lld_rtn_beat(lld_rtn_beat),
      .lld_rtn_last(lld_rtn_last),
      .lld_rtn_data(lld_rtn_data),
      .lld_rtn_poison(lld_rtn_poison),
      .lld_cmp_unbook_valid(lld_cmp_unbook_valid),
      .lld_trk_rd_done_valid(lld_trk_rd_done_valid),
      .lld_trk_rd_done_trk(lld_trk_rd_done_trk),
      .lld_trk_rd_done_refetch(lld_trk_rd_done_refetch),
      .lld_ev_valid(lld_ev_valid),
      .lld_ev_class(lld_ev_class),
      .lld_ev_addr(lld_ev_addr),
      .lld_ev_node(lld_ev_node),
      .lld_ev_info(lld_ev_info),
      .lld_ev_cnt(lld_ev_cnt)
  );

endmodule
