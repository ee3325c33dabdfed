// Completion generator checks
`default_nettype none
`include "vh_widths.vh"

module vh_cmp_chk (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  cmp_egr_rsp_valid,
    input wire [ `VH_RSP_W-1:0] cmp_egr_rsp_flit,
    input wire                  egr_cmp_rsp_ready,
    input wire                  cmp_egr_dat_valid,
    input wire [ `VH_DAT_W-1:0] cmp_egr_dat_flit,
    input wire                  egr_cmp_dat_ready,
    input wire                  trk_cmp_hdr_valid,
    input wire [ `VH_TRK_W-1:0] trk_cmp_hdr_trk,
    input wire [`VH_RESP_W-1:0] trk_cmp_hdr_resp,
    input wire                  mem_cmp_rd_dirty_valid,
    input wire [ `VH_TRK_W-1:0] mem_cmp_rd_dirty_trk,
    input wire                  trk_cmp_dat_valid,
    input wire [ `VH_TRK_W-1:0] trk_cmp_dat_trk,
    input wire                  trk_cmp_dat_src,
    input wire                  trk_cmp_dat_poison,
    input wire                  cmp_trk_dat_ready,
    input wire                  trk_cmp_rsp_valid,
    input wire                  cmp_trk_rsp_ready,
    input wire                  arb_cmp_rsp_valid,
    input wire                  cmp_arb_rsp_ready,
    input wire                  ing_err_valid,
    input wire                  cmp_ing_err_ready,
    input wire                  lld_egr,
    input wire [ `VH_TRK_W-1:0] lld_rtn_idx,
    input wire                  lld_cmp_book_valid,
    input wire                  lld_cmp_unbook_valid,
    input wire                  cmp_lld_book_ready,
    input wire                  mem_egr,
    input wire [ `VH_TRK_W-1:0] mem_rtn_trk,
    input wire                  cmp_mem_rtn_ready,
    input wire                  cmp_trk_sent_valid,
    input wire [ `VH_TRK_W-1:0] cmp_trk_sent_trk,
    input wire [           3:0] booked,
    input wire [           3:0] queue_level,
    input wire                  queue_push,
    input wire                  queue_in_ready,
    input wire                  locked,
    input wire [           1:0] locked_source,
    input wire                  dat_load,
    input wire [           1:0] selected,
    input wire [ `VH_TRK_W-1:0] entry_trk,
    input wire                  entry_beat,
    input wire                  entry_last
);

  `include "vh_params.vh"
  `include "vh_flit.vh"

  // Egress handshakes hold their flit
  a_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_egr_rsp_valid && !egr_cmp_rsp_ready |=> cmp_egr_rsp_valid && $stable(
      cmp_egr_rsp_flit
  ));

  a_dat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_egr_dat_valid && !egr_cmp_dat_ready |=> cmp_egr_dat_valid && $stable(
      cmp_egr_dat_flit
  ));

  // Producers hold their requests until taken
  a_trk_rsp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_cmp_rsp_valid && !cmp_trk_rsp_ready |=> trk_cmp_rsp_valid);

  a_arb_rsp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      arb_cmp_rsp_valid && !cmp_arb_rsp_ready |=> arb_cmp_rsp_valid);

  a_ing_err_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_err_valid && !cmp_ing_err_ready |=> ing_err_valid);

  a_trk_dat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_cmp_dat_valid && !cmp_trk_dat_ready |=> trk_cmp_dat_valid);

  // A served dirty read is rewritten to UD after the memory interface's notice, and that
  // rewrite is the next header of the tracker
  reg [63:0] rewrite_due;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rewrite_due <= 64'd0;
    else begin
      if (trk_cmp_hdr_valid) rewrite_due[trk_cmp_hdr_trk] <= 1'b0;
      if (mem_cmp_rd_dirty_valid) rewrite_due[mem_cmp_rd_dirty_trk] <= 1'b1;
    end
  end

  wire rewrite = trk_cmp_hdr_valid && rewrite_due[trk_cmp_hdr_trk];

  a_rewrite_ud :
  assert property (@(posedge clk) disable iff (!rst_n) rewrite |-> trk_cmp_hdr_resp == VH_ST_UD);

  // A tracker's header is written no later than its data arrives and stays until the data has left
  reg [63:0] hdr_live;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) hdr_live <= 64'd0;
    else begin
      if (cmp_trk_sent_valid) hdr_live[cmp_trk_sent_trk] <= 1'b0;
      if (trk_cmp_hdr_valid && !rewrite) hdr_live[trk_cmp_hdr_trk] <= 1'b1;
    end
  end

  wire [63:0] hdr_seen = hdr_live | (trk_cmp_hdr_valid ? (64'd1 << trk_cmp_hdr_trk) : 64'd0);

  a_hdr_before_lld :
  assert property (@(posedge clk) disable iff (!rst_n) lld_egr |-> hdr_seen[lld_rtn_idx]);

  a_hdr_before_mem :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_egr && cmp_mem_rtn_ready |-> hdr_seen[mem_rtn_trk]);

  // Every beat of a line reaches the requester once. A tracker's next line starts with the
  // first header other than a rewrite written after its last beat, and error completions
  // name no tracker.
  reg  [63:0] line_out;
  reg  [63:0] first_out;
  reg  [63:0] second_out;
  wire        close_job = trk_cmp_dat_poison && !trk_cmp_dat_src;
  wire        tracker_load = dat_load && (selected != 2'd3);
  wire        next_line = trk_cmp_hdr_valid && !rewrite && line_out[trk_cmp_hdr_trk];
  wire        load_next_line = next_line && (trk_cmp_hdr_trk == entry_trk);
  wire        load_again = entry_beat ? second_out[entry_trk] : first_out[entry_trk];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_out   <= 64'd0;
      first_out  <= 64'd0;
      second_out <= 64'd0;
    end else begin
      if (next_line) begin
        line_out[trk_cmp_hdr_trk]   <= 1'b0;
        first_out[trk_cmp_hdr_trk]  <= 1'b0;
        second_out[trk_cmp_hdr_trk] <= 1'b0;
      end
      if (tracker_load) begin
        if (entry_beat) second_out[entry_trk] <= 1'b1;
        else first_out[entry_trk] <= 1'b1;
        if (entry_last) line_out[entry_trk] <= 1'b1;
      end
    end
  end

  // A timeout close that finds its line already gone needs no header, because it sends nothing
  a_hdr_before_trk :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_cmp_dat_valid && cmp_trk_dat_ready && !(close_job && line_out[trk_cmp_dat_trk]) |->
      hdr_seen[trk_cmp_dat_trk]);

  // A timeout close sends only the beats that memory has not
  reg close_active;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) close_active <= 1'b0;
    else if (trk_cmp_dat_valid && cmp_trk_dat_ready) close_active <= close_job;
  end

  wire close_load = dat_load && (selected == 2'd2) && close_active;

  // The beats of a close are left to a_close_no_resend. A resent beat would fail both
  // assertions in one cycle, and the simulation stops at whichever is checked first.
  a_beat_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      tracker_load && !close_load |-> load_next_line || !load_again);

  a_close_no_resend :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_load |-> load_next_line || !load_again);

  // Both beats of a tracker's line carry one resp, whichever source sent each of them
  reg       out_error;
  reg       out_last;
  reg [5:0] out_trk;
  always @(posedge clk) begin
    if (dat_load) begin
      out_error <= selected == 2'd3;
      out_last  <= entry_last;
      out_trk   <= entry_trk;
    end
  end

  wire                 dat_take = cmp_egr_dat_valid && egr_cmp_dat_ready && !out_error;
  wire                 take_beat = cmp_egr_dat_flit[VH_DAT_BEAT_BIT];
  wire [VH_RESP_W-1:0] take_resp = cmp_egr_dat_flit[VH_DAT_RESP_LSB+:VH_RESP_W];
  reg  [         63:0] half_sent;
  reg  [VH_RESP_W-1:0] half_resp                                                       [0:63];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) half_sent <= 64'd0;
    else if (dat_take) half_sent[out_trk] <= !take_beat && !out_last;
  end

  always @(posedge clk) begin
    if (dat_take && !take_beat) half_resp[out_trk] <= take_resp;
  end

  a_line_one_resp :
  assert property (@(posedge clk) disable iff (!rst_n)
      dat_take && take_beat && half_sent[out_trk] |-> take_resp == half_resp[out_trk]);

  // Bookings
  a_book_only_ready :
  assert property (@(posedge clk) disable iff (!rst_n) lld_cmp_book_valid |-> cmp_lld_book_ready);

  a_unbook_booked :
  assert property (@(posedge clk) disable iff (!rst_n) lld_cmp_unbook_valid |-> booked >= 4'd2);

  a_lld_beat_booked :
  assert property (@(posedge clk) disable iff (!rst_n) lld_egr |-> booked != 4'd0);

  a_queue_within_bookings :
  assert property (@(posedge clk) disable iff (!rst_n) (booked + queue_level) <= 5'd8);

  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> queue_in_ready);

  // A line, once started, is finished before any other source loads
  a_line_whole :
  assert property (@(posedge clk) disable iff (!rst_n) locked && dat_load |-> selected == locked_source);

endmodule

bind vh_cmp vh_cmp_chk u_vh_cmp_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cmp_egr_rsp_valid(cmp_egr_rsp_valid),
    .cmp_egr_rsp_flit(cmp_egr_rsp_flit),
    .egr_cmp_rsp_ready(egr_cmp_rsp_ready),
    .cmp_egr_dat_valid(cmp_egr_dat_valid),
    .cmp_egr_dat_flit(cmp_egr_dat_flit),
    .egr_cmp_dat_ready(egr_cmp_dat_ready),
    .trk_cmp_hdr_valid(trk_cmp_hdr_valid),
    .trk_cmp_hdr_trk(trk_cmp_hdr_trk),
    .trk_cmp_hdr_resp(trk_cmp_hdr_resp),
    .mem_cmp_rd_dirty_valid(mem_cmp_rd_dirty_valid),
    .mem_cmp_rd_dirty_trk(mem_cmp_rd_dirty_trk),
    .trk_cmp_dat_valid(trk_cmp_dat_valid),
    .trk_cmp_dat_trk(trk_cmp_dat_trk),
    .trk_cmp_dat_src(trk_cmp_dat_src),
    .trk_cmp_dat_poison(trk_cmp_dat_poison),
    .cmp_trk_dat_ready(cmp_trk_dat_ready),
    .trk_cmp_rsp_valid(trk_cmp_rsp_valid),
    .cmp_trk_rsp_ready(cmp_trk_rsp_ready),
    .arb_cmp_rsp_valid(arb_cmp_rsp_valid),
    .cmp_arb_rsp_ready(cmp_arb_rsp_ready),
    .ing_err_valid(ing_err_valid),
    .cmp_ing_err_ready(cmp_ing_err_ready),
    .lld_egr(lld_egr),
    .lld_rtn_idx(lld_rtn_idx[5:0]),
    .lld_cmp_book_valid(lld_cmp_book_valid),
    .lld_cmp_unbook_valid(lld_cmp_unbook_valid),
    .cmp_lld_book_ready(cmp_lld_book_ready),
    .mem_egr(mem_egr),
    .mem_rtn_trk(mem_rtn_trk),
    .cmp_mem_rtn_ready(cmp_mem_rtn_ready),
    .cmp_trk_sent_valid(cmp_trk_sent_valid),
    .cmp_trk_sent_trk(cmp_trk_sent_trk),
    .booked(booked),
    .queue_level(queue_level),
    .queue_push(queue_push),
    .queue_in_ready(queue_in_ready),
    .locked(locked),
    .locked_source(locked_source),
    .dat_load(dat_load),
    .selected(selected),
    .entry_trk(entry_trk),
    .entry_beat(entry_beat),
    .entry_last(entry_last)
);

`default_nettype wire
