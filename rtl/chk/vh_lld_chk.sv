// LLC data array checks
`default_nettype none
module vh_lld_chk (
    input wire clk,
    input wire rst_n,
    input wire lld_rtn_valid,
    input wire [1:0] lld_rtn_dst,
    input wire [6:0] lld_rtn_idx,
    input wire lld_rtn_beat,
    input wire lld_rtn_last,
    input wire lld_cmp_book_valid,
    input wire lld_cmp_unbook_valid,
    input wire cmp_lld_book_ready,
    input wire lld_trk_rd_done_valid,
    input wire lld_dbuf_rd_valid,
    input wire [6:0] lld_dbuf_rd_buf,
    input wire lld_dbuf_rd_beat,
    input wire dbuf_lld_rd_ready,
    input wire dbuf_lld_rd_rvalid,
    input wire lld_mem_rd_valid,
    input wire [4:0] lld_mem_rd_slot,
    input wire lld_mem_rd_beat,
    input wire mem_lld_rd_ready,
    input wire mem_lld_rd_rvalid,
    input wire start_valid,
    input wire [1:0] start_bank,
    input wire [1:0] start_dst,
    input wire dbuf_lld_hold,
    input wire rd1_valid,
    input wire [1:0] rd1_bank,
    input wire fill_write_valid,
    input wire [1:0] fill_write_bank,
    input wire fix_issue,
    input wire scrub_fix_issue,
    input wire scrub_fix_valid,
    input wire [1:0] scrub_fix_bank,
    input wire [1:0] fix_bank,
    input wire [4:0] q_count_max,
    input wire [3:0] q_nonempty,
    input wire scrub_start,
    input wire [1:0] scrub_rd_bank,
    input wire scrub_want,
    input wire scrub_due,
    input wire scrub_slot,
    input wire llt_lld_scrub_valid,
    input wire lld_ras_scrub_done
);

  localparam [1:0] DST_EGR = 2'd0;
  localparam [1:0] DST_BUF = 2'd1;
  localparam [1:0] DST_WQ = 2'd2;
  localparam Q_DEPTH = 16;

  // No read into a line buffer starts while the line buffers hold them off
  a_buf_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid && (start_dst == DST_BUF) |-> !dbuf_lld_hold);

  // Bank port use
  a_bank_one_use :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(start_valid && rd1_valid)
      && !(start_valid && fill_write_valid && (start_bank == fill_write_bank))
      && !(rd1_valid && fill_write_valid && (rd1_bank == fill_write_bank))
      && !(scrub_start && (start_valid || rd1_valid))
      && !(scrub_start && fill_write_valid && (scrub_rd_bank == fill_write_bank)));

  a_fix_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      fix_issue |-> !(start_valid && (start_bank == fix_bank))
      && !(rd1_valid && (rd1_bank == fix_bank))
      && !(scrub_start && (scrub_rd_bank == fix_bank))
      && !(fill_write_valid && (fill_write_bank == fix_bank)));

  a_scrub_fix_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_fix_issue |-> !(start_valid && (start_bank == scrub_fix_bank))
      && !(rd1_valid && (rd1_bank == scrub_fix_bank))
      && !(scrub_start && (scrub_rd_bank == scrub_fix_bank))
      && !(fix_issue && (fix_bank == scrub_fix_bank))
      && !(fill_write_valid && (fill_write_bank == scrub_fix_bank)));

  // Scrub reads only on a bank with no demand access queued unless its wait ran out, one beat
  // at a time
  a_scrub_lowest :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_start |-> (!q_nonempty[scrub_rd_bank] || scrub_slot) && !scrub_fix_valid);

  a_scrub_slot_used :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_slot |-> !start_valid && (scrub_start || scrub_fix_issue));

  // A scrub access whose wait ran out gets its bank cycle within 8 cycles
  a_scrub_share :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_due |-> ##[0:8] (scrub_start || scrub_fix_issue || !scrub_want));

  a_scrub_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_start |=> !scrub_start [* 3]);

  // One scrub pass at a time, and each one ends exactly once
  reg scrub_open;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) scrub_open <= 1'b0;
    else if (llt_lld_scrub_valid) scrub_open <= 1'b1;
    else if (lld_ras_scrub_done) scrub_open <= 1'b0;
  end

  a_scrub_one_pass :
  assert property (@(posedge clk) disable iff (!rst_n) llt_lld_scrub_valid |-> !scrub_open);

  a_scrub_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) lld_ras_scrub_done |-> scrub_open);

  a_beat1_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid |=> rd1_valid && (rd1_bank == $past(
      start_bank
  )));

  // Queues
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) q_count_max <= Q_DEPTH);

  // Return bus: beat 1 right after beat 0, same destination
  a_rtn_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lld_rtn_valid && !lld_rtn_beat) |=> lld_rtn_valid && lld_rtn_beat
          && (lld_rtn_idx == $past(
      lld_rtn_idx
  )) && (lld_rtn_dst == $past(
      lld_rtn_dst
  )));

  a_rtn_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      lld_rtn_valid |-> (lld_rtn_last == lld_rtn_beat));

  a_rtn_beat1_alone :
  assert property (@(posedge clk) disable iff (!rst_n) (lld_rtn_valid && lld_rtn_beat) |-> $past(
      lld_rtn_valid && !lld_rtn_beat
  ));

  // Egress bookings
  a_book_ready :
  assert property (@(posedge clk) disable iff (!rst_n) lld_cmp_book_valid |-> cmp_lld_book_ready);

  integer booked;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) booked <= 0;
    else
      booked <= booked + (lld_cmp_book_valid ? 2 : 0)
          - ((lld_rtn_valid && (lld_rtn_dst == DST_EGR)) ? 1 : 0) - (lld_cmp_unbook_valid ? 2 : 0);
  end

  a_egr_booked :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lld_rtn_valid && (lld_rtn_dst == DST_EGR)) |-> (booked > 0));

  a_booked_sane :
  assert property (@(posedge clk) disable iff (!rst_n) (booked >= 0) && (booked <= 8));

  a_done_not_wq :
  assert property (@(posedge clk) disable iff (!rst_n)
      lld_trk_rd_done_valid |-> !(lld_rtn_valid && (lld_rtn_dst == DST_WQ)));

  // Fill source reads: stable until taken, data two cycles later
  a_dbuf_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lld_dbuf_rd_valid && !dbuf_lld_rd_ready) |=> lld_dbuf_rd_valid
          && $stable(
      lld_dbuf_rd_buf
  ) && $stable(
      lld_dbuf_rd_beat
  ));

  a_mem_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lld_mem_rd_valid && !mem_lld_rd_ready) |=> lld_mem_rd_valid
          && $stable(
      lld_mem_rd_slot
  ) && $stable(
      lld_mem_rd_beat
  ));

  a_dbuf_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lld_dbuf_rd_valid && dbuf_lld_rd_ready) |-> ##2 dbuf_lld_rd_rvalid);

  a_mem_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lld_mem_rd_valid && mem_lld_rd_ready) |-> ##2 mem_lld_rd_rvalid);

  a_one_fill_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(lld_dbuf_rd_valid && lld_mem_rd_valid));

endmodule

bind vh_lld vh_lld_chk u_chk (.*);

`default_nettype wire
