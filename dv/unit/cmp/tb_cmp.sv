// Completion generator testbench: timeout closes and dirty rewrites of streamed memory reads
module tb_cmp;

  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  `include "vh_flit.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam logic [6:0] HOME_ID = 7'd70;

  logic clk = 1'b0;
  always #5 clk = ~clk;
  logic rst_n;
  int   cycle;
  always @(posedge clk) cycle <= cycle + 1;

  // Stimulus
  logic trk_cmp_hdr_valid;
  logic [5:0] trk_cmp_hdr_trk;
  logic [6:0] trk_cmp_hdr_tgt;
  logic [7:0] trk_cmp_hdr_txnid;
  logic [8:0] trk_cmp_hdr_htid;
  logic [2:0] trk_cmp_hdr_resp;
  logic trk_cmp_dat_valid;
  logic [5:0] trk_cmp_dat_trk;
  logic trk_cmp_dat_src;
  logic trk_cmp_dat_poison;
  logic mem_cmp_rd_dirty_valid;
  logic [5:0] mem_cmp_rd_dirty_trk;
  logic mem_rtn_valid;
  logic [5:0] mem_rtn_trk;
  logic mem_rtn_beat;
  logic [255:0] mem_rtn_data;
  logic [3:0] mem_rtn_poison;
  logic egr_cmp_dat_ready;
  logic [1:0] mem_cmp_rtn_valid;
  logic [11:0] mem_cmp_rtn_trk;
  logic trk_cmp_rsp_valid;
  logic [5:0] trk_cmp_rsp_trk;
  logic dbuf_cmp_rd_rvalid;
  logic [255:0] dbuf_rd_data;

  // Outputs
  wire cmp_egr_rsp_valid;
  wire [VH_RSP_W-1:0] cmp_egr_rsp_flit;
  wire cmp_egr_dat_valid;
  wire [VH_DAT_W-1:0] cmp_egr_dat_flit;
  wire cmp_ing_err_ready;
  wire cmp_arb_rsp_ready;
  wire cmp_trk_rsp_ready;
  wire cmp_trk_dat_ready;
  wire cmp_lld_book_ready;
  wire cmp_mem_rtn_ready;
  wire cmp_trk_sent_valid;
  wire [5:0] cmp_trk_sent_trk;
  wire cmp_trk_rsp_sent_valid;
  wire [5:0] cmp_trk_rsp_sent_trk;
  wire cmp_dbuf_rd_valid;
  wire [5:0] cmp_dbuf_rd_trk;
  wire cmp_dbuf_rd_beat;
  wire cmp_amo_rd_valid;
  wire [5:0] cmp_amo_rd_trk;

  vh_cmp u_cmp (
      .clk(clk),
      .rst_n(rst_n),
      .strap_node_id(HOME_ID),
      .ing_err_valid(1'b0),
      .ing_err_opc('0),
      .ing_err_src('0),
      .ing_err_txnid('0),
      .arb_cmp_rsp_valid(1'b0),
      .arb_cmp_rsp_opc('0),
      .arb_cmp_rsp_tgt('0),
      .arb_cmp_rsp_txnid('0),
      .arb_cmp_rsp_qos('0),
      .trk_cmp_rsp_valid(trk_cmp_rsp_valid),
      .trk_cmp_rsp_opc(VH_RSP_COMP),
      .trk_cmp_rsp_tgt(7'd5),
      .trk_cmp_rsp_txnid(8'h3c),
      .trk_cmp_rsp_trk(trk_cmp_rsp_trk),
      .trk_cmp_rsp_htid('0),
      .trk_cmp_rsp_resp('0),
      .trk_cmp_rsp_err(VH_ERR_DERR),
      .trk_cmp_hdr_valid(trk_cmp_hdr_valid),
      .trk_cmp_hdr_trk(trk_cmp_hdr_trk),
      .trk_cmp_hdr_tgt(trk_cmp_hdr_tgt),
      .trk_cmp_hdr_txnid(trk_cmp_hdr_txnid),
      .trk_cmp_hdr_htid(trk_cmp_hdr_htid),
      .trk_cmp_hdr_resp(trk_cmp_hdr_resp),
      .trk_cmp_hdr_err(VH_ERR_OK),
      .trk_cmp_dat_valid(trk_cmp_dat_valid),
      .trk_cmp_dat_trk(trk_cmp_dat_trk),
      .trk_cmp_dat_src(trk_cmp_dat_src),
      .trk_cmp_dat_poison(trk_cmp_dat_poison),
      .lld_rtn_valid(1'b0),
      .lld_rtn_dst(VH_DST_EGR),
      .lld_rtn_idx('0),
      .lld_rtn_beat(1'b0),
      .lld_rtn_last(1'b0),
      .lld_rtn_data('0),
      .lld_rtn_poison('0),
      .lld_cmp_book_valid(1'b0),
      .lld_cmp_unbook_valid(1'b0),
      .mem_rtn_valid(mem_rtn_valid),
      .mem_rtn_dst(VH_DST_EGR),
      .mem_rtn_trk(mem_rtn_trk),
      .mem_rtn_beat(mem_rtn_beat),
      .mem_rtn_last(mem_rtn_beat),
      .mem_rtn_data(mem_rtn_data),
      .mem_rtn_poison(mem_rtn_poison),
      .mem_cmp_rtn_valid(mem_cmp_rtn_valid),
      .mem_cmp_rtn_trk(mem_cmp_rtn_trk),
      .mem_cmp_rd_dirty_valid(mem_cmp_rd_dirty_valid),
      .mem_cmp_rd_dirty_trk(mem_cmp_rd_dirty_trk),
      .egr_cmp_rsp_ready(1'b1),
      .egr_cmp_dat_ready(egr_cmp_dat_ready),
      .dbuf_cmp_rd_ready(1'b1),
      .dbuf_cmp_rd_rvalid(dbuf_cmp_rd_rvalid),
      .dbuf_rd_data(dbuf_rd_data),
      .dbuf_rd_poison(4'd0),
      .amo_cmp_rd_rvalid(1'b0),
      .amo_cmp_rd_data('0),
      .amo_cmp_rd_poison(1'b0),
      .cmp_egr_rsp_valid(cmp_egr_rsp_valid),
      .cmp_egr_rsp_flit(cmp_egr_rsp_flit),
      .cmp_egr_dat_valid(cmp_egr_dat_valid),
      .cmp_egr_dat_flit(cmp_egr_dat_flit),
      .cmp_ing_err_ready(cmp_ing_err_ready),
      .cmp_arb_rsp_ready(cmp_arb_rsp_ready),
      .cmp_trk_rsp_ready(cmp_trk_rsp_ready),
      .cmp_trk_dat_ready(cmp_trk_dat_ready),
      .cmp_lld_book_ready(cmp_lld_book_ready),
      .cmp_mem_rtn_ready(cmp_mem_rtn_ready),
      .cmp_trk_sent_valid(cmp_trk_sent_valid),
      .cmp_trk_sent_trk(cmp_trk_sent_trk),
      .cmp_trk_rsp_sent_valid(cmp_trk_rsp_sent_valid),
      .cmp_trk_rsp_sent_trk(cmp_trk_rsp_sent_trk),
      .cmp_dbuf_rd_valid(cmp_dbuf_rd_valid),
      .cmp_dbuf_rd_trk(cmp_dbuf_rd_trk),
      .cmp_dbuf_rd_beat(cmp_dbuf_rd_beat),
      .cmp_amo_rd_valid(cmp_amo_rd_valid),
      .cmp_amo_rd_trk(cmp_amo_rd_trk)
  );

  task automatic fail(input string why);
    $display("TEST FAILED at cycle %0d: %s", cycle, why);
    $fatal(1);
  endtask

  // Line buffer read port, one cycle of latency
  always @(posedge clk) begin
    dbuf_cmp_rd_rvalid <= rst_n && cmp_dbuf_rd_valid;
    dbuf_rd_data <= {240'd0, 2'd0, cmp_dbuf_rd_trk, 7'd0, cmp_dbuf_rd_beat};
  end

  function automatic logic [255:0] buffer_beat(input int trk, input bit beat);
    return {240'd0, 2'd0, 6'(trk), 7'd0, beat};
  endfunction

  // Egress and sent reports
  logic [VH_DAT_W-1:0] dat_q[$];
  logic [VH_RSP_W-1:0] rsp_q[$];
  int sent_cnt[64];
  int rsp_sent_cnt[64];

  always @(posedge clk) begin
    if (rst_n) begin
      if (cmp_egr_dat_valid && egr_cmp_dat_ready) dat_q.push_back(cmp_egr_dat_flit);
      if (cmp_trk_sent_valid) sent_cnt[cmp_trk_sent_trk]++;
      if (cmp_egr_rsp_valid) rsp_q.push_back(cmp_egr_rsp_flit);
      if (cmp_trk_rsp_sent_valid) rsp_sent_cnt[cmp_trk_rsp_sent_trk]++;
    end
  end

  // Egress backpressure: none, light or heavy
  int stall_mode;
  always @(negedge clk) begin
    case (stall_mode)
      0: egr_cmp_dat_ready <= 1'b1;
      1: egr_cmp_dat_ready <= ($urandom_range(0, 2) != 0);
      3: egr_cmp_dat_ready <= 1'b0;
      default: egr_cmp_dat_ready <= ($urandom_range(0, 7) == 0);
    endcase
  end

  // Headers. A rewrite keeps the txnid and changes UC to UD.
  logic [7:0] txnid_of[64];
  logic [2:0] resp_of [64];

  task automatic drive_hdr(input int trk);
    trk_cmp_hdr_valid = 1'b1;
    trk_cmp_hdr_trk   = 6'(trk);
    trk_cmp_hdr_tgt   = 7'(trk % 40);
    trk_cmp_hdr_txnid = txnid_of[trk];
    trk_cmp_hdr_htid  = {1'b0, 2'd1, 6'(trk)};
    trk_cmp_hdr_resp  = resp_of[trk];
  endtask

  task automatic write_hdr(input int trk);
    txnid_of[trk] = 8'($urandom());
    resp_of[trk]  = VH_ST_UC;
    @(negedge clk);
    drive_hdr(trk);
    @(negedge clk);
    trk_cmp_hdr_valid = 1'b0;
  endtask

  task automatic rewrite_hdr(input int trk);
    resp_of[trk] = VH_ST_UD;
    @(negedge clk);
    drive_hdr(trk);
    @(negedge clk);
    trk_cmp_hdr_valid = 1'b0;
  endtask

  // Memory beats, in the order the return queue gives them. The task returns at the falling
  // edge after the beat has loaded.
  logic [255:0] mem_data[64][2];
  logic [  3:0] mem_psn [64][2];

  task automatic mem_beat(input int trk, input bit beat);
    mem_data[trk][beat] = {
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    };
    mem_psn[trk][beat] = ($urandom_range(0, 3) == 0) ? 4'($urandom()) : 4'd0;
    @(negedge clk);
    mem_rtn_valid  = 1'b1;
    mem_rtn_trk    = 6'(trk);
    mem_rtn_beat   = beat;
    mem_rtn_data   = mem_data[trk][beat];
    mem_rtn_poison = mem_psn[trk][beat];
    @(posedge clk);
    while (!cmp_mem_rtn_ready) @(posedge clk);
    @(negedge clk);
    mem_rtn_valid = 1'b0;
  endtask

  // CompData job, driven from the falling edge it is called at. A timeout close is poisoned
  // and names neither the line buffer nor the ALU.
  task automatic dat_job(input int trk, input bit poison, input bit with_header);
    trk_cmp_dat_valid  = 1'b1;
    trk_cmp_dat_trk    = 6'(trk);
    trk_cmp_dat_src    = 1'b0;
    trk_cmp_dat_poison = poison;
    if (with_header) begin
      txnid_of[trk] = 8'($urandom());
      resp_of[trk]  = VH_ST_UC;
      drive_hdr(trk);
    end
    @(posedge clk);
    while (!cmp_trk_dat_ready) @(posedge clk);
    @(negedge clk);
    trk_cmp_dat_valid = 1'b0;
    if (with_header) trk_cmp_hdr_valid = 1'b0;
  endtask

  // Expected flits
  typedef struct {
    int trk;
    logic [7:0] txnid;
    logic [2:0] resp;
    bit beat;
    logic [255:0] data;
    logic [3:0] psn;
  } beat_t;

  beat_t expected[$];
  int expected_sent[64];

  function automatic void expect_beat(input int trk, input bit beat, input logic [255:0] data,
                                      input logic [3:0] psn);
    expected.push_back('{trk, txnid_of[trk], resp_of[trk], beat, data, psn});
  endfunction

  // Every expected flit leaves once, in order per tracker, and nothing else leaves
  task automatic drain(input string what);
    int guard = 0;
    stall_mode = 0;
    repeat (10) @(posedge clk);
    while (dat_q.size() < expected.size() && guard < 100) begin
      @(posedge clk);
      guard++;
    end
    repeat (10) @(posedge clk);
    if (dat_q.size() != expected.size())
      fail($sformatf("%s: %0d CompData beats, expected %0d", what, dat_q.size(), expected.size()));
    if (rsp_q.size() != 0) fail($sformatf("%s: RSP flit without a source", what));
    for (int t = 0; t < 64; t++) begin
      beat_t want[$] = expected.find(e) with (e.trk == t);
      int n = 0;
      foreach (dat_q[i]) begin
        logic [VH_DAT_W-1:0] f = dat_q[i];
        if (f[VH_DAT_HTID_LSB+:6] != 6'(t)) continue;
        if (n >= want.size()) fail($sformatf("%s: extra beat for tracker %0d", what, t));
        if (f[VH_DAT_OPC_LSB+:VH_DAT_OPC_W] !== VH_DAT_COMP_DATA ||
            f[VH_DAT_TGT_LSB+:7] !== 7'(t % 40) || f[VH_DAT_TXN_LSB+:8] !== want[n].txnid ||
            f[VH_DAT_HTID_LSB+:9] !== {1'b0, 2'd1, 6'(t)} ||
            f[VH_DAT_RESP_LSB+:3] !== want[n].resp || f[VH_DAT_ERR_LSB+:2] !== VH_ERR_OK)
          fail($sformatf("%s: header of tracker %0d", what, t));
        if (f[VH_DAT_BEAT_BIT] !== want[n].beat)
          fail($sformatf(
               "%s: tracker %0d beat %0d where %0d was due",
               what,
               t,
               f[VH_DAT_BEAT_BIT],
               want[n].beat
               ));
        if (f[VH_DAT_PSN_LSB+:4] !== want[n].psn || f[VH_DAT_DATA_LSB+:256] !== want[n].data)
          fail($sformatf("%s: tracker %0d beat %0d data or poison", what, t, want[n].beat));
        n++;
      end
      if (n != want.size()) fail($sformatf("%s: tracker %0d sent %0d beats", what, t, n));
      if (sent_cnt[t] != expected_sent[t])
        fail($sformatf(
             "%s: tracker %0d reported sent %0d times, expected %0d",
             what,
             t,
             sent_cnt[t],
             expected_sent[t]
             ));
    end
    dat_q.delete();
    expected.delete();
  endtask

  // One line of a tracker: memory streams none, beat 0 or both beats, and then a timeout
  // close may follow. A close after beat 0 alone stands for a read whose beat 1 the detach
  // dropped.
  task automatic streamed_line(input int trk, input int streamed, input bit close, input int gap);
    // The tracker's previous line has left, as before any reuse
    while (sent_cnt[trk] != expected_sent[trk]) @(negedge clk);
    write_hdr(trk);
    for (int b = 0; b < streamed; b++) begin
      mem_beat(trk, b[0]);
      expect_beat(trk, b[0], mem_data[trk][b], mem_psn[trk][b]);
    end
    if (streamed == 2) expected_sent[trk]++;

    // With no gap the close is taken in the cycle after the last streamed beat loaded,
    // the earliest that the tracker can hand it over after the detach
    if (close) begin
      repeat (gap) @(negedge clk);
      dat_job(trk, 1'b1, 1'b0);
      for (int b = streamed; b < 2; b++) expect_beat(trk, b[0], '0, 4'hf);
      if (streamed < 2) expected_sent[trk]++;
    end
  endtask

  task automatic directed();
    // Nothing streamed: the close sends the whole line
    streamed_line(1, 0, 1'b1, 0);
    drain("close, nothing streamed");

    // Beat 0 streamed: the close sends only a poisoned zero beat 1
    for (int gap = 0; gap < 4; gap++) begin
      stall_mode = (gap % 2 == 0) ? 2 : 0;
      streamed_line(2 + gap, 1, 1'b1, gap);
      drain($sformatf("close after beat 0, gap %0d", gap));
    end

    // Both beats streamed: the close sends nothing and reports nothing
    for (int gap = 0; gap < 4; gap++) begin
      stall_mode = (gap % 2 == 0) ? 2 : 0;
      streamed_line(6 + gap, 2, 1'b1, gap);
      drain($sformatf("close after both beats, gap %0d", gap));
    end

    // A whole streamed line with no close, then the tracker's next line is closed unstreamed
    streamed_line(10, 2, 1'b0, 0);
    streamed_line(10, 0, 1'b1, 0);
    drain("close of the next line after a whole streamed line");

    // The same with the header of the next line written in the cycle of the close
    streamed_line(11, 2, 1'b0, 0);
    while (sent_cnt[11] != expected_sent[11]) @(negedge clk);
    dat_job(11, 1'b1, 1'b1);
    expect_beat(11, 1'b0, '0, 4'hf);
    expect_beat(11, 1'b1, '0, 4'hf);
    expected_sent[11]++;
    drain("close with its header after a whole streamed line");

    // A line buffer job after beat 0 was streamed on another tracker
    streamed_line(12, 1, 1'b0, 0);
    write_hdr(13);
    dat_job(13, 1'b0, 1'b0);
    expect_beat(13, 1'b0, buffer_beat(13, 1'b0), 4'd0);
    expect_beat(13, 1'b1, buffer_beat(13, 1'b1), 4'd0);
    expected_sent[13]++;
    dat_job(12, 1'b1, 1'b0);
    expect_beat(12, 1'b1, '0, 4'hf);
    expected_sent[12]++;
    drain("close beside a line buffer job");
  endtask

  // A close whose beat 0 was taken from R before the timeout but still waits in the return
  // queue, here behind a line buffer job that egress holds. The close waits for that beat and
  // then sends only a poisoned zero beat 1.
  task automatic close_behind_queued_beat(input int trk, input int other);
    stall_mode = 3;
    write_hdr(other);
    write_hdr(trk);
    dat_job(other, 1'b0, 1'b0);
    expect_beat(other, 1'b0, buffer_beat(other, 1'b0), 4'd0);
    expect_beat(other, 1'b1, buffer_beat(other, 1'b1), 4'd0);
    expected_sent[other]++;
    while (!cmp_egr_dat_valid) @(negedge clk);
    mem_data[trk][0] = {8{$urandom()}};
    mem_psn[trk][0] = 4'd0;
    mem_rtn_valid = 1'b1;
    mem_rtn_trk = 6'(trk);
    mem_rtn_beat = 1'b0;
    mem_rtn_data = mem_data[trk][0];
    mem_rtn_poison = 4'd0;
    mem_cmp_rtn_valid = 2'b01;
    mem_cmp_rtn_trk = {6'd0, 6'(trk)};
    expect_beat(trk, 1'b0, mem_data[trk][0], 4'd0);
    trk_cmp_dat_valid = 1'b1;
    trk_cmp_dat_trk = 6'(trk);
    trk_cmp_dat_src = 1'b0;
    trk_cmp_dat_poison = 1'b1;
    expect_beat(trk, 1'b1, '0, 4'hf);
    expected_sent[trk]++;
    repeat (20) @(negedge clk);
    stall_mode = 1;
    fork
      begin
        @(posedge clk);
        while (!cmp_mem_rtn_ready) @(posedge clk);
        @(negedge clk);
        mem_rtn_valid = 1'b0;
        mem_cmp_rtn_valid = 2'b00;
      end
      begin
        @(posedge clk);
        while (!cmp_trk_dat_ready) @(posedge clk);
        @(negedge clk);
        trk_cmp_dat_valid = 1'b0;
      end
    join
    drain("close behind a queued memory beat");
  endtask

  // An error Comp carries htid 0, and its sent report still names the tracker
  task automatic error_comp(input int trk);
    @(negedge clk);
    trk_cmp_rsp_valid = 1'b1;
    trk_cmp_rsp_trk   = 6'(trk);
    @(posedge clk);
    while (!cmp_trk_rsp_ready) @(posedge clk);
    @(negedge clk);
    trk_cmp_rsp_valid = 1'b0;
    repeat (4) @(negedge clk);
    if (rsp_q.size() != 1 || rsp_q[0][VH_RSP_HTID_LSB+:VH_HTID_W] != '0 ||
        rsp_q[0][VH_RSP_TXN_LSB+:VH_TXN_W] != 8'h3c)
      fail("error Comp flit");
    if (rsp_sent_cnt[trk] != 1) fail($sformatf("error Comp of tracker %0d not reported sent", trk));
    rsp_q.delete();
  endtask

  // Beats loaded for egress per tracker, and where each rewrite landed among the beats of its
  // line: before beat 0, with beat 0, between the beats, with beat 1, after both
  int loaded_cnt[64];
  int line_base[64];
  int landed[5];

  always @(posedge clk) begin
    if (rst_n && trk_cmp_hdr_valid && trk_cmp_hdr_resp == VH_ST_UD) begin
      int n;
      n = loaded_cnt[trk_cmp_hdr_trk] - line_base[trk_cmp_hdr_trk];
      if (u_cmp.dat_load && u_cmp.entry_trk == trk_cmp_hdr_trk) landed[2*n+1]++;
      else landed[2*n]++;
    end
    if (rst_n && u_cmp.dat_load) loaded_cnt[u_cmp.entry_trk]++;
  end

  // A read served dirty: the notice, then the beats that memory streams, and the rewrite to UD
  // once a given number of them has loaded. A close waits for the rewrite, as in the tracker.
  task automatic served_line(input int trk, input int streamed, input int rewrite_after,
                             input int rewrite_delay, input int beat_delay);
    bit rewritten = 1'b0;
    while (sent_cnt[trk] != expected_sent[trk]) @(negedge clk);
    write_hdr(trk);
    line_base[trk] = loaded_cnt[trk];
    mem_cmp_rd_dirty_valid = 1'b1;
    mem_cmp_rd_dirty_trk = 6'(trk);
    @(negedge clk);
    mem_cmp_rd_dirty_valid = 1'b0;
    resp_of[trk] = VH_ST_UD;
    fork
      begin
        repeat (beat_delay) @(negedge clk);
        for (int b = 0; b < streamed; b++) begin
          mem_beat(trk, b[0]);
          expect_beat(trk, b[0], mem_data[trk][b], mem_psn[trk][b]);
        end
        if (streamed == 2) expected_sent[trk]++;
        while (!rewritten) @(negedge clk);
        if (streamed < 2 || $urandom_range(0, 1) == 1) begin
          dat_job(trk, 1'b1, 1'b0);
          for (int b = streamed; b < 2; b++) expect_beat(trk, b[0], '0, 4'hf);
          if (streamed < 2) expected_sent[trk]++;
        end
      end
      begin
        while (loaded_cnt[trk] - line_base[trk] < rewrite_after) @(negedge clk);
        repeat (rewrite_delay) @(negedge clk);
        rewrite_hdr(trk);
        rewritten = 1'b1;
      end
    join
  endtask

  task automatic served_lines();
    served_line(30, 2, 2, 0, 0);
    drain("rewrite after both served beats, then a close");
    served_line(31, 1, 1, 0, 0);
    drain("rewrite after served beat 0, then a close");
    for (int i = 0; i < 600; i++) begin
      int streamed = $urandom_range(0, 2);
      stall_mode = $urandom_range(0, 2);
      served_line($urandom_range(24, 31), streamed, $urandom_range(0, streamed), $urandom_range(0, 2
                  ), $urandom_range(0, 3));
      if (i % 8 == 7) drain($sformatf("served line %0d", i));
    end
    drain("served lines");
    $display("rewrites before, with and after beat 0, with and after beat 1: %0d %0d %0d %0d %0d",
             landed[0], landed[1], landed[2], landed[3], landed[4]);
    for (int c = 0; c < 5; c++) if (landed[c] < 10) fail("rewrite case not reached");
  endtask

  // Random lines on a few trackers, each run to its end before the tracker is used again
  int closes[3];

  task automatic random_lines();
    for (int i = 0; i < 400; i++) begin
      int trk = $urandom_range(16, 23);
      int streamed = $urandom_range(0, 2);
      // Beat 1 of a half-streamed read is missing only when the timeout detached it
      bit close = (streamed == 1) || ($urandom_range(0, 3) != 0);
      stall_mode = $urandom_range(0, 2);
      if (close) closes[streamed]++;
      streamed_line(trk, streamed, close, $urandom_range(0, 3));
      if (i % 8 == 7) drain($sformatf("random line %0d", i));
    end
    drain("random lines");
    $display("closes after 0, 1 and 2 streamed beats: %0d %0d %0d", closes[0], closes[1],
             closes[2]);
    if (closes[0] < 20 || closes[1] < 20 || closes[2] < 20) fail("close cases not reached");
  endtask

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    stall_mode = 0;
    trk_cmp_hdr_valid = 1'b0;
    trk_cmp_dat_valid = 1'b0;
    mem_rtn_valid = 1'b0;
    mem_cmp_rd_dirty_valid = 1'b0;
    mem_cmp_rtn_valid = 2'b00;
    mem_cmp_rtn_trk = '0;
    trk_cmp_rsp_valid = 1'b0;
    trk_cmp_rsp_trk = '0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    error_comp(9);
    close_behind_queued_beat(40, 41);
    directed();
    random_lines();
    served_lines();

    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #5ms;
    fail("timeout");
  end

endmodule
