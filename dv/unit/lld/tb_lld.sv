// Unit testbench for the LLC data array
module tb_lld;

  localparam SET_W = 4;
  localparam SET_N = 1 << SET_W;
  localparam [1:0] DST_EGR = 2'd0;
  localparam [1:0] DST_BUF = 2'd1;
  localparam [1:0] DST_WQ = 2'd2;
  localparam EV_LLD_CE = 19;
  localparam EV_LLD_UE = 20;

  reg clk = 1'b0;
  reg rst_n = 1'b1;
  always #5 clk = !clk;

  // Stimulus
  reg dir_p4_lld_rd_valid = 0;
  reg [SET_W-1:0] dir_p4_lld_rd_set = 0;
  reg [3:0] dir_p4_lld_rd_way = 0;
  reg [5:0] dir_p4_lld_rd_trk = 0;
  reg [1:0] dir_p4_lld_rd_dst = 0;
  reg dir_p4_lld_rd_dirty = 0;
  reg dir_p4_lld_wr_valid = 0;
  reg [SET_W-1:0] dir_p4_lld_wr_set = 0;
  reg [3:0] dir_p4_lld_wr_way = 0;
  reg [6:0] dir_p4_lld_wr_buf = 0;
  reg dir_p4_lld_wr_wq = 0;
  reg dir_p4_wq_valid = 0;
  reg [41:0] dir_p4_wq_line = 0;
  reg dir_p4_wq_src_llc = 0;
  reg [SET_W-1:0] dir_p4_wq_set = 0;
  reg [3:0] dir_p4_wq_way = 0;
  reg [6:0] dir_p4_wq_buf = 0;
  reg dir_p4_wq_notify = 0;
  reg [5:0] dir_p4_wq_trk = 0;
  reg [4:0] mem_wq_slot_next = 0;
  reg dbuf_lld_rd_ready = 0;
  reg [255:0] dbuf_rd_data = 0;
  reg [31:0] dbuf_rd_be = 0;
  reg [3:0] dbuf_rd_poison = 0;
  reg dbuf_lld_rd_rvalid = 0;
  reg cmp_lld_book_ready = 0;
  reg dbuf_lld_hold = 0;
  reg mem_lld_rd_ready = 0;
  reg mem_lld_rd_rvalid = 0;
  reg [255:0] mem_lld_rd_data = 0;
  reg [3:0] mem_lld_rd_poison = 0;
  reg llt_lld_scrub_valid = 0;
  reg [SET_W-1:0] llt_lld_scrub_set = 0;
  reg [15:0] llt_lld_scrub_ways = 0;
  reg [15:0] llt_lld_scrub_dirty = 0;

  wire lld_p3_busy;
  wire lld_rtn_valid;
  wire [1:0] lld_rtn_dst;
  wire [6:0] lld_rtn_idx;
  wire lld_rtn_beat;
  wire lld_rtn_last;
  wire [255:0] lld_rtn_data;
  wire [3:0] lld_rtn_poison;
  wire lld_cmp_book_valid;
  wire lld_cmp_unbook_valid;
  wire lld_trk_rd_done_valid;
  wire [5:0] lld_trk_rd_done_trk;
  wire lld_trk_rd_done_refetch;
  wire lld_wr_done_valid;
  wire [6:0] lld_wr_done_buf;
  wire lld_dbuf_rd_valid;
  wire [6:0] lld_dbuf_rd_buf;
  wire lld_dbuf_rd_beat;
  wire lld_mem_rd_valid;
  wire [4:0] lld_mem_rd_slot;
  wire lld_mem_rd_beat;
  wire lld_ev_valid;
  wire [4:0] lld_ev_class;
  wire [47:0] lld_ev_addr;
  wire [6:0] lld_ev_node;
  wire [15:0] lld_ev_info;
  wire [31:0] lld_ev_cnt;
  wire lld_ras_scrub_done;
  wire [15:0] lld_ras_scrub_drop;

  vh_lld #(
      .SET_W(SET_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .dir_p4_lld_rd_valid(dir_p4_lld_rd_valid),
      .dir_p4_lld_rd_set(dir_p4_lld_rd_set),
      .dir_p4_lld_rd_way(dir_p4_lld_rd_way),
      .dir_p4_lld_rd_trk(dir_p4_lld_rd_trk),
      .dir_p4_lld_rd_dst(dir_p4_lld_rd_dst),
      .dir_p4_lld_rd_dirty(dir_p4_lld_rd_dirty),
      .dir_p4_lld_wr_valid(dir_p4_lld_wr_valid),
      .dir_p4_lld_wr_set(dir_p4_lld_wr_set),
      .dir_p4_lld_wr_way(dir_p4_lld_wr_way),
      .dir_p4_lld_wr_buf(dir_p4_lld_wr_buf),
      .dir_p4_lld_wr_wq(dir_p4_lld_wr_wq),
      .dir_p4_wq_valid(dir_p4_wq_valid),
      .dir_p4_wq_line(dir_p4_wq_line),
      .dir_p4_wq_src_llc(dir_p4_wq_src_llc),
      .dir_p4_wq_set(dir_p4_wq_set),
      .dir_p4_wq_way(dir_p4_wq_way),
      .dir_p4_wq_buf(dir_p4_wq_buf),
      .dir_p4_wq_notify(dir_p4_wq_notify),
      .dir_p4_wq_trk(dir_p4_wq_trk),
      .mem_wq_slot_next(mem_wq_slot_next),
      .llt_lld_scrub_valid(llt_lld_scrub_valid),
      .llt_lld_scrub_set(llt_lld_scrub_set),
      .llt_lld_scrub_ways(llt_lld_scrub_ways),
      .llt_lld_scrub_dirty(llt_lld_scrub_dirty),
      .dbuf_lld_rd_ready(dbuf_lld_rd_ready),
      .dbuf_rd_data(dbuf_rd_data),
      .dbuf_rd_be(dbuf_rd_be),
      .dbuf_rd_poison(dbuf_rd_poison),
      .dbuf_lld_rd_rvalid(dbuf_lld_rd_rvalid),
      .cmp_lld_book_ready(cmp_lld_book_ready),
      .dbuf_lld_hold(dbuf_lld_hold),
      .mem_lld_rd_ready(mem_lld_rd_ready),
      .mem_lld_rd_rvalid(mem_lld_rd_rvalid),
      .mem_lld_rd_data(mem_lld_rd_data),
      .mem_lld_rd_poison(mem_lld_rd_poison),
      .lld_p3_busy(lld_p3_busy),
      .lld_rtn_valid(lld_rtn_valid),
      .lld_rtn_dst(lld_rtn_dst),
      .lld_rtn_idx(lld_rtn_idx),
      .lld_rtn_beat(lld_rtn_beat),
      .lld_rtn_last(lld_rtn_last),
      .lld_rtn_data(lld_rtn_data),
      .lld_rtn_poison(lld_rtn_poison),
      .lld_cmp_book_valid(lld_cmp_book_valid),
      .lld_cmp_unbook_valid(lld_cmp_unbook_valid),
      .lld_trk_rd_done_valid(lld_trk_rd_done_valid),
      .lld_trk_rd_done_trk(lld_trk_rd_done_trk),
      .lld_trk_rd_done_refetch(lld_trk_rd_done_refetch),
      .lld_wr_done_valid(lld_wr_done_valid),
      .lld_wr_done_buf(lld_wr_done_buf),
      .lld_dbuf_rd_valid(lld_dbuf_rd_valid),
      .lld_dbuf_rd_buf(lld_dbuf_rd_buf),
      .lld_dbuf_rd_beat(lld_dbuf_rd_beat),
      .lld_mem_rd_valid(lld_mem_rd_valid),
      .lld_mem_rd_slot(lld_mem_rd_slot),
      .lld_mem_rd_beat(lld_mem_rd_beat),
      .lld_ev_valid(lld_ev_valid),
      .lld_ev_class(lld_ev_class),
      .lld_ev_addr(lld_ev_addr),
      .lld_ev_node(lld_ev_node),
      .lld_ev_info(lld_ev_info),
      .lld_ev_cnt(lld_ev_cnt),
      .lld_ras_scrub_done(lld_ras_scrub_done),
      .lld_ras_scrub_drop(lld_ras_scrub_drop)
  );

  // Reference model of the array contents and of the sources
  reg [255:0] model_data[0:SET_N-1][0:15][0:1];
  reg [3:0] model_psn[0:SET_N-1][0:15][0:1];
  reg [255:0] buf_data[0:71][0:1];
  reg [3:0] buf_psn[0:71][0:1];
  reg [255:0] slot_data[0:31][0:1];
  bit [71:0] buf_busy;
  bit [31:0] slot_busy;
  bit [63:0] trk_busy;
  bit model_known[0:SET_N-1][0:15];
  int fill_cyc[0:SET_N-1][0:15];
  int resets_done = 0;
  int set_last[0:SET_N-1];

  // Expected returns, keyed by destination and index
  typedef struct {
    reg [255:0] data[2];
    reg [3:0] psn[2];
    reg [3:0] mask[2];
    bit refetch;
    bit known;
    int issued;
  } exp_t;
  exp_t exp_tab[int];

  int cyc = 0;
  int errors = 0;
  int reads_done = 0;
  int fills_done = 0;
  int booked = 0;
  int ce_seen = 0;
  int ue_seen = 0;
  int unbook_seen = 0;
  bit scrub_open = 0;
  int scrub_passes = 0;
  reg [15:0] scrub_drop;
  bit lat_check = 0;
  int lat_issue = 0;
  // Uncorrectable events as {set, way, beat, chunk}
  int ue_log[$];
  int lat_seen = -1;

  function automatic int key(input [1:0] dst, input [6:0] idx);
    key = dst * 256 + idx;
  endfunction

  task automatic fail(input string msg);
    $display("ERROR at cycle %0d: %s", cyc, msg);
    errors++;
  endtask

  always @(posedge clk) begin
    cyc <= cyc + 1;
  end

  // Line buffer read port
  reg dq1_valid = 0;
  reg [6:0] dq1_buf;
  reg dq1_beat;
  always @(posedge clk) begin
    dbuf_lld_rd_ready <= ($urandom % 4) != 0;
    dq1_valid <= lld_dbuf_rd_valid && dbuf_lld_rd_ready;
    dq1_buf <= lld_dbuf_rd_buf;
    dq1_beat <= lld_dbuf_rd_beat;
    dbuf_lld_rd_rvalid <= dq1_valid;
    dbuf_rd_data <= dq1_valid ? buf_data[dq1_buf][dq1_beat] : {8{32'hdead_beef}};
    dbuf_rd_poison <= dq1_valid ? buf_psn[dq1_buf][dq1_beat] : 4'hx;
    dbuf_rd_be <= '1;
  end

  // Write-queue read port for restore fills
  reg mq1_valid = 0;
  reg [4:0] mq1_slot;
  reg mq1_beat;
  always @(posedge clk) begin
    mem_lld_rd_ready <= ($urandom % 3) != 0;
    mq1_valid <= lld_mem_rd_valid && mem_lld_rd_ready;
    mq1_slot <= lld_mem_rd_slot;
    mq1_beat <= lld_mem_rd_beat;
    mem_lld_rd_rvalid <= mq1_valid;
    mem_lld_rd_data <= mq1_valid ? slot_data[mq1_slot][mq1_beat] : {8{32'hdead_beef}};
    mem_lld_rd_poison <= 4'hf;
    // The slot is reusable once its last beat has been read out
    if (mq1_valid && mq1_beat) slot_busy[mq1_slot] = 0;
  end

  // Egress bookings
  always @(posedge clk) begin
    booked = booked + (lld_cmp_book_valid ? 2 : 0) - (lld_cmp_unbook_valid ? 2 : 0)
        - ((lld_rtn_valid && lld_rtn_dst == DST_EGR) ? 1 : 0);
    cmp_lld_book_ready <= (booked <= 4) && (lat_check || (($urandom % 5) != 0));
    if (lld_cmp_unbook_valid) unbook_seen++;
  end

  // The line buffers hold reads into them now and then, for up to 7 cycles at a time
  int hold_left = 0;
  int hold_seen = 0;
  always @(posedge clk) begin
    if (hold_left > 0) hold_left--;
    else if (!lat_check && ($urandom % 40) == 0) hold_left = 1 + ($urandom % 7);
    dbuf_lld_hold <= (hold_left > 0);
    if (dbuf_lld_hold) hold_seen++;
  end

  // Return checks
  always @(posedge clk) begin
    if (rst_n && lld_rtn_valid) begin
      int k;
      k = key(lld_rtn_dst, lld_rtn_idx);
      if (!exp_tab.exists(k))
        fail($sformatf("unexpected return dst %0d idx %0d", lld_rtn_dst, lld_rtn_idx));
      else begin
        if (exp_tab[k].refetch) fail("beat of a refetched line was sent");
        if (((lld_rtn_data ^ exp_tab[k].data[lld_rtn_beat]) & mask_bits(
                exp_tab[k].mask[lld_rtn_beat]
            )) != 0)
          fail($sformatf(
               "data mismatch dst %0d idx %0d beat %0d", lld_rtn_dst, lld_rtn_idx, lld_rtn_beat));
        if (exp_tab[k].known && lld_rtn_poison != exp_tab[k].psn[lld_rtn_beat])
          fail($sformatf(
               "poison mismatch dst %0d idx %0d beat %0d: %h vs %h",
               lld_rtn_dst,
               lld_rtn_idx,
               lld_rtn_beat,
               lld_rtn_poison,
               exp_tab[k].psn[lld_rtn_beat]
               ));
        if (lld_rtn_last != lld_rtn_beat) fail("last flag");
        if (lat_check && lld_rtn_dst == DST_EGR && !lld_rtn_beat && lat_seen < 0) lat_seen = cyc;
        if (lld_rtn_beat && lld_rtn_dst == DST_WQ) begin
          exp_tab.delete(k);
          slot_busy[lld_rtn_idx[4:0]] = 0;
          reads_done++;
        end
      end
    end
    if (rst_n && lld_trk_rd_done_valid) begin
      int k;
      k = key(DST_EGR, {1'b0, lld_trk_rd_done_trk});
      if (!exp_tab.exists(k)) k = key(DST_BUF, {1'b0, lld_trk_rd_done_trk});
      if (!exp_tab.exists(k)) fail("done for a tracker with no read");
      else begin
        if (lld_trk_rd_done_refetch != exp_tab[k].refetch) fail("refetch flag");
        exp_tab.delete(k);
        trk_busy[lld_trk_rd_done_trk] = 0;
        reads_done++;
      end
    end
    if (rst_n && lld_wr_done_valid) begin
      if (!buf_busy[lld_wr_done_buf]) fail("fill done for an idle buffer");
      buf_busy[lld_wr_done_buf] = 0;
      fills_done++;
    end
    if (rst_n && lld_ev_cnt[EV_LLD_CE]) ce_seen++;
    if (rst_n && lld_ev_cnt[EV_LLD_UE]) ue_seen++;
    if (rst_n && lld_ev_valid && lld_ev_class == EV_LLD_UE) begin
      if (lld_ev_cnt[EV_LLD_UE] !== 1'b1) fail("UE logged but not counted");
      ue_log.push_back(
          lld_ev_addr[11+:SET_W] * 256 + lld_ev_info[15:12] * 16
                       + lld_ev_info[10] * 4 + lld_ev_info[9:8]);
    end
    if (rst_n && lld_ras_scrub_done) begin
      if (!scrub_open) fail("scrub done with no pass open");
      scrub_open = 0;
      scrub_passes++;
      scrub_drop = lld_ras_scrub_drop;
    end
  end

  function automatic [255:0] mask_bits(input [3:0] m);
    for (int c = 0; c < 4; c++) mask_bits[c*64+:64] = m[c] ? 64'hffff_ffff_ffff_ffff : 64'h0;
  endfunction

  // One directory op at P4: optional read, victim read and fill, all on one set
  task automatic clear_p4();
    dir_p4_lld_rd_valid <= 0;
    dir_p4_lld_wr_valid <= 0;
    dir_p4_wq_valid <= 0;
    llt_lld_scrub_valid <= 0;
  endtask

  // Scrub pass handed over by the tag stage; no P4 op of the set may be in the same cycle
  task automatic scrub_cmd(input int set, input [15:0] ways, input [15:0] dirty);
    scrub_open = 1;
    llt_lld_scrub_valid <= 1;
    llt_lld_scrub_set   <= set[SET_W-1:0];
    llt_lld_scrub_ways  <= ways;
    llt_lld_scrub_dirty <= dirty;
  endtask

  task automatic scrub_wait();
    int n;
    n = 0;
    while (scrub_open && n < 2000) begin
      @(posedge clk);
      n++;
    end
    if (scrub_open) fail("scrub pass never ended");
  endtask

  // Eight random draws for an idle index below size, or -1
  function automatic int pick_free(input bit [71:0] busy, input int size);
    int i;
    for (int n = 0; n < 8; n++) begin
      i = $urandom % size;
      if (!busy[i]) return i;
    end
    return -1;
  endfunction

  // Fill of a way from a line buffer with fresh data, poisoned at random when asked
  task automatic buffer_fill(input int set, input int way, input int bufi, input bit poison);
    buf_busy[bufi] = 1;
    fill_cyc[set][way] = cyc;
    for (int b = 0; b < 2; b++) begin
      buf_data[bufi][b] = {
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
      };
      // One statement on purpose: as an if, Verilator moved the next data draw ahead of it
      buf_psn[bufi][b] = poison ? ((($urandom % 4) == 0) ? 4'($urandom) : 4'h0) : 4'h0;
      model_data[set][way][b] = buf_data[bufi][b];
      model_psn[set][way][b] = buf_psn[bufi][b];
    end
    dir_p4_lld_wr_valid <= 1;
    dir_p4_lld_wr_set <= set[SET_W-1:0];
    dir_p4_lld_wr_way <= way[3:0];
    dir_p4_lld_wr_buf <= bufi[6:0];
    dir_p4_lld_wr_wq <= 0;
  endtask

  task automatic issue_read(input int set, input int way, input int trk, input [1:0] dst,
                            input bit dirty, input bit refetch, input [3:0] bad0, input [3:0] bad1);
    int   k;
    exp_t e;
    k = key(dst, trk[6:0]);
    e.data[0] = model_data[set][way][0];
    e.data[1] = model_data[set][way][1];
    e.psn[0] = model_psn[set][way][0] | bad0;
    e.psn[1] = model_psn[set][way][1] | bad1;
    e.known = model_known[set][way];
    e.mask[0] = e.known ? ~bad0 : 4'h0;
    e.mask[1] = e.known ? ~bad1 : 4'h0;
    e.refetch = refetch;
    e.issued = cyc + 1;
    exp_tab[k] = e;
    trk_busy[trk] = 1;
    dir_p4_lld_rd_valid <= 1;
    dir_p4_lld_rd_set   <= set[SET_W-1:0];
    dir_p4_lld_rd_way   <= way[3:0];
    dir_p4_lld_rd_trk   <= trk[5:0];
    dir_p4_lld_rd_dst   <= dst;
    dir_p4_lld_rd_dirty <= dirty;
  endtask

  task automatic random_op();
    int set;
    int way;
    int kind;
    int trk;
    int slot;
    int fslot;
    int bufi;
    bit use_wq;
    set = $urandom % SET_N;
    if (cyc - set_last[set] < 4 || lld_p3_busy) begin
      clear_p4();
      return;
    end
    kind = $urandom % 8;
    way = $urandom % 16;
    set_last[set] = cyc + 1;
    clear_p4();

    // A scrub pass instead of an op, with no error in the array it writes nothing back
    if (!scrub_open && ($urandom % 40) == 0) begin
      scrub_cmd(set, 16'($urandom), 16'($urandom));
      return;
    end

    // Read for a tracker
    if (kind <= 3) begin
      trk = pick_free(trk_busy, 64);
      if (trk >= 0)
        issue_read(set, way, trk, ($urandom % 2) ? DST_EGR : DST_BUF, $urandom % 2, 0, 0, 0);
    end

    // Victim read into the write queue, then a fill of the same way
    if (kind >= 3) begin
      if (kind >= 5) begin
        slot = pick_free(slot_busy, 32);
        if (slot >= 0) begin
          exp_t e;
          e.data[0] = model_data[set][way][0];
          e.data[1] = model_data[set][way][1];
          e.psn[0] = model_psn[set][way][0];
          e.psn[1] = model_psn[set][way][1];
          e.known = model_known[set][way];
          e.mask[0] = e.known ? 4'hf : 4'h0;
          e.mask[1] = e.known ? 4'hf : 4'h0;
          e.refetch = 0;
          e.issued = cyc + 1;
          exp_tab[key(DST_WQ, slot[6:0])] = e;
          slot_busy[slot] = 1;
          dir_p4_wq_valid <= 1;
          dir_p4_wq_src_llc <= 1;
          dir_p4_wq_set <= set[SET_W-1:0];
          dir_p4_wq_way <= way[3:0];
          dir_p4_wq_line <= {$urandom, $urandom};
          mem_wq_slot_next <= slot[4:0];
        end
      end
      use_wq = ($urandom % 6) == 0;
      if (use_wq) begin
        fslot = pick_free(slot_busy, 32);
        if (fslot >= 0) begin
          slot_busy[fslot] = 1;
          fill_cyc[set][way] = cyc;
          model_known[set][way] = 1;
          for (int b = 0; b < 2; b++) begin
            slot_data[fslot][b] = {8{$urandom}};
            model_data[set][way][b] = slot_data[fslot][b];
            model_psn[set][way][b] = 4'hf;
          end
          dir_p4_lld_wr_valid <= 1;
          dir_p4_lld_wr_set <= set[SET_W-1:0];
          dir_p4_lld_wr_way <= way[3:0];
          dir_p4_lld_wr_buf <= {2'b00, fslot[4:0]};
          dir_p4_lld_wr_wq <= 1;
        end
      end else begin
        bufi = pick_free(buf_busy, 72);
        if (bufi >= 0) begin
          buffer_fill(set, way, bufi, 1);
          model_known[set][way] = 1;
        end
      end
    end
  endtask

  // Reset under traffic: outputs stay quiet, lines whose fill was cut off are unknown, and the
  // first cycle after reset already carries a command
  task automatic mid_reset();
    clear_p4();
    rst_n <= 0;
    for (int n = 0; n < 4; n++) begin
      @(posedge clk);
      if (n > 0 && (lld_rtn_valid || lld_dbuf_rd_valid || lld_mem_rd_valid || lld_cmp_book_valid
          || lld_wr_done_valid || lld_trk_rd_done_valid || lld_ev_valid || lld_p3_busy
          || lld_ras_scrub_done))
        fail("output active during reset");
    end
    // Any fill of the last few hundred cycles may have been cut off
    for (int st = 0; st < SET_N; st++)
      for (int w = 0; w < 16; w++) if (cyc - fill_cyc[st][w] < 300) model_known[st][w] = 0;
    for (int b = 0; b < 72; b++) buf_busy[b] = 0;
    for (int sl = 0; sl < 32; sl++) slot_busy[sl] = 0;
    for (int t = 0; t < 64; t++) trk_busy[t] = 0;
    exp_tab.delete();
    scrub_open = 0;
    booked = 0;
    rst_n <= 1;
    resets_done++;
  endtask

  task automatic wait_idle();
    int n;
    n = 0;
    while ((exp_tab.size() != 0 || dut.q_count_max != 0) && n < 2000) begin
      @(posedge clk);
      n++;
    end
    repeat (6) @(posedge clk);
    if (exp_tab.size() != 0) fail($sformatf("%0d reads never completed", exp_tab.size()));
  endtask

  // Flip bits of one stored beat, at (set, way, beat), chunk and bit positions given
  task automatic flip(input int set, input int way, input int beat, input int pos);
    int bank;
    int addr;
    bank = set % 4;
    addr = ((set / 4) * 16 + way) * 2 + beat;
    case (bank)
      0: dut.g_bank[0].u_ram.mem[addr][pos] = !dut.g_bank[0].u_ram.mem[addr][pos];
      1: dut.g_bank[1].u_ram.mem[addr][pos] = !dut.g_bank[1].u_ram.mem[addr][pos];
      2: dut.g_bank[2].u_ram.mem[addr][pos] = !dut.g_bank[2].u_ram.mem[addr][pos];
      default: dut.g_bank[3].u_ram.mem[addr][pos] = !dut.g_bank[3].u_ram.mem[addr][pos];
    endcase
  endtask

  function automatic [291:0] peek(input int set, input int way, input int beat);
    int addr;
    addr = ((set / 4) * 16 + way) * 2 + beat;
    case (set % 4)
      0: peek = dut.g_bank[0].u_ram.mem[addr];
      1: peek = dut.g_bank[1].u_ram.mem[addr];
      2: peek = dut.g_bank[2].u_ram.mem[addr];
      default: peek = dut.g_bank[3].u_ram.mem[addr];
    endcase
  endfunction

  task automatic single_read(input int set, input int way, input [1:0] dst, input bit dirty,
                             input bit refetch, input [3:0] bad0, input [3:0] bad1);
    @(posedge clk);
    issue_read(set, way, 5, dst, dirty, refetch, bad0, bad1);
    @(posedge clk);
    clear_p4();
    wait_idle();
  endtask

  // Read of a line with a flipped bit, with a fill of the same way in the same op
  task automatic read_then_fill(input int set, input int way, input int beat, input int pos);
    int bufi;
    flip(set, way, beat, pos);
    @(posedge clk);
    issue_read(set, way, 11, DST_BUF, 0, 0, 0, 0);
    bufi = 40 + way;
    buffer_fill(set, way, bufi, 0);
    @(posedge clk);
    clear_p4();
    wait_idle();
  endtask

  // Fill of one way from a line buffer, with fresh data and no poison
  task automatic fill_way(input int set, input int way, input int bufi);
    @(posedge clk);
    buffer_fill(set, way, bufi, 0);
    model_known[set][way] = 1;
    @(posedge clk);
    clear_p4();
    wait_idle();
  endtask

  initial begin
    for (int s = 0; s < SET_N; s++) begin
      set_last[s] = -10;
      for (int w = 0; w < 16; w++) begin
        model_known[s][w] = 1;
        fill_cyc[s][w] = -1000;
      end
      for (int w = 0; w < 16; w++)
      for (int b = 0; b < 2; b++) begin
        model_data[s][w][b] = '0;
        model_psn[s][w][b]  = '0;
      end
    end
    for (int s = 0; s < SET_N; s++)
    for (int w = 0; w < 16; w++)
    for (int b = 0; b < 2; b++) begin
      dut.g_bank[0].u_ram.mem[((s/4)*16+w)*2+b] = '0;
      dut.g_bank[1].u_ram.mem[((s/4)*16+w)*2+b] = '0;
      dut.g_bank[2].u_ram.mem[((s/4)*16+w)*2+b] = '0;
      dut.g_bank[3].u_ram.mem[((s/4)*16+w)*2+b] = '0;
    end

    // Every flop starts random, so the asynchronous reset needs a falling edge before the first
    // clock. Otherwise a fill write left valid at power-up lands in a bank at that clock.
    #1 rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1;
    repeat (3) @(posedge clk);

    // Random traffic with a reset in the middle
    for (int i = 0; i < 6000; i++) begin
      @(posedge clk);
      if (i == 3000) mid_reset();
      random_op();
    end
    @(posedge clk);
    clear_p4();
    wait_idle();
    scrub_wait();
    $display("random phase: %0d reads, %0d buffer fills, %0d scrub passes", reads_done, fills_done,
             scrub_passes);
    if (scrub_passes < 3) fail("too few scrub passes completed");
    if (reads_done < 1000) fail("too few reads completed");
    if (resets_done != 1) fail("reset under traffic did not run");

    // Idle latency: P4 read in cycle t gives beat 0 on the bus in cycle t + 4
    lat_check = 1;
    repeat (2) @(posedge clk);
    issue_read(6, 3, 9, DST_EGR, 0, 0, 0, 0);
    lat_issue = cyc + 1;
    @(posedge clk);
    clear_p4();
    wait_idle();
    lat_check = 0;
    $display("idle read latency %0d cycles", lat_seen - lat_issue);
    if (lat_seen - lat_issue != 4)
      fail($sformatf("idle latency %0d, expected 4", lat_seen - lat_issue));

    // Single-bit error is corrected
    flip(5, 2, 0, 73 + 17);
    single_read(5, 2, DST_BUF, 0, 0, 0, 0);
    if (ce_seen != 1) fail($sformatf("expected one corrected event, saw %0d", ce_seen));

    // The corrected beat was written back, so a second read finds no error
    single_read(5, 2, DST_BUF, 0, 0, 0, 0);
    if (ce_seen != 1) fail($sformatf("corrected beat not written back, %0d events", ce_seen));

    // A fill right behind the read must not be overwritten by the stale correction
    for (int i = 0; i < 16; i++) begin
      read_then_fill(2 + (i % 4), i, i % 2, (i % 4) * 73 + (5 * i) % 73);
      single_read(2 + (i % 4), i, DST_BUF, 0, 0, 0, 0);
      if (ce_seen != 2 + i) fail($sformatf("read %0d after a fill: %0d events", i, ce_seen));
    end

    // Double-bit error in a clean line: nothing is sent, the tracker refetches
    flip(9, 7, 1, 2 * 73 + 3);
    flip(9, 7, 1, 2 * 73 + 40);
    single_read(9, 7, DST_EGR, 0, 1, 0, 0);
    if (ue_seen != 1) fail("expected one uncorrectable event");
    if (unbook_seen != 1) fail("egress booking not released");
    if (booked != 0) fail($sformatf("bookings left: %0d", booked));

    // The same error in a dirty line poisons only that chunk
    single_read(9, 7, DST_BUF, 1, 0, 4'b0000, 4'b0100);
    if (ue_seen != 2) fail("expected a second uncorrectable event");

    // Scrub, correctable error in a clean way: written back, counted, nothing to drop
    begin
      reg [291:0] saved;
      int ce0;
      int ue0;
      ce0   = ce_seen;
      ue0   = ue_seen;
      saved = peek(5, 4, 1);
      flip(5, 4, 1, 73 + 9);
      @(posedge clk);
      scrub_cmd(5, 16'h0050, 16'h0000);
      @(posedge clk);
      clear_p4();
      scrub_wait();
      repeat (4) @(posedge clk);
      if (ce_seen != ce0 + 1) fail($sformatf("scrub CE: %0d events", ce_seen - ce0));
      if (peek(5, 4, 1) !== saved) fail("scrub CE not written back");
      if (scrub_drop != 0) fail("scrub CE asked for a drop");

      // Uncorrectable chunk in a dirty way: rewritten poisoned with good check bits
      flip(6, 1, 0, 2 * 73 + 4);
      flip(6, 1, 0, 2 * 73 + 30);
      @(posedge clk);
      scrub_cmd(6, 16'h0003, 16'h0002);
      @(posedge clk);
      clear_p4();
      scrub_wait();
      repeat (4) @(posedge clk);
      if (ue_seen != ue0 + 1) fail($sformatf("scrub dirty UE: %0d events", ue_seen - ue0));
      if (scrub_drop != 0) fail("scrub dirty UE asked for a drop");
      ue0 = ue_seen;
      single_read(6, 1, DST_BUF, 1, 0, 4'b0100, 4'b0000);
      if (ue_seen != ue0) fail("dirty UE chunk not rewritten with good check bits");

      // Uncorrectable chunk in a clean way: reported for a drop, not rewritten
      flip(7, 3, 1, 1 * 73 + 6);
      flip(7, 3, 1, 1 * 73 + 60);
      saved = peek(7, 3, 1);
      @(posedge clk);
      scrub_cmd(7, 16'h0108, 16'h0100);
      @(posedge clk);
      clear_p4();
      scrub_wait();
      repeat (4) @(posedge clk);
      if (ue_seen != ue0 + 1) fail($sformatf("scrub clean UE: %0d events", ue_seen - ue0));
      if (scrub_drop != 16'h0008) fail($sformatf("scrub clean UE drop %h", scrub_drop));
      if (peek(7, 3, 1) !== saved) fail("clean UE line was rewritten");

      // A demand fill right after the pass wins over the scrub of that way
      flip(10, 2, 0, 0 * 73 + 11);
      flip(10, 2, 0, 0 * 73 + 12);
      @(posedge clk);
      scrub_cmd(10, 16'h0004, 16'h0000);
      @(posedge clk);
      llt_lld_scrub_valid <= 0;
      buffer_fill(10, 2, 50, 0);
      model_known[10][2] = 1;
      @(posedge clk);
      clear_p4();
      scrub_wait();
      wait_idle();
      if (scrub_drop != 0) fail("way written after the pass was still reported for a drop");
      ue0 = ue_seen;
      single_read(10, 2, DST_BUF, 0, 0, 4'b0000, 4'b0000);
      if (ue_seen != ue0) fail("scrub overwrote a demand fill");

      // Demand reads keep their idle latency while a pass reads every way of their bank
      lat_check = 1;
      lat_seen  = -1;
      @(posedge clk);
      scrub_cmd(12, 16'hffff, 16'h00ff);
      @(posedge clk);
      clear_p4();
      repeat (3) @(posedge clk);
      issue_read(8, 5, 9, DST_EGR, 0, 0, 0, 0);
      lat_issue = cyc + 1;
      @(posedge clk);
      clear_p4();
      wait_idle();
      lat_check = 0;
      if (lat_seen - lat_issue != 4)
        fail($sformatf("read latency %0d during a scrub pass, expected 4", lat_seen - lat_issue));
      scrub_wait();

      // Time of a pass of 16 ways on an idle array, from the handover to the end report
      begin
        int t0;
        @(posedge clk);
        scrub_cmd(13, 16'hffff, 16'h0000);
        t0 = cyc + 1;
        @(posedge clk);
        clear_p4();
        scrub_wait();
        $display("idle scrub pass of 16 ways: %0d cycles", cyc - t0);
        if (cyc - t0 > 8 * 16 + 4) fail($sformatf("idle scrub pass took %0d cycles", cyc - t0));
      end

      // A pass of 16 ways under reads that keep every start cycle of the pipeline busy still
      // ends within its bound, with the reads losing one start cycle per scrub beat
      begin
        int t0;
        int reads0;
        int trk;
        reads0 = reads_done;
        @(posedge clk);
        scrub_cmd(12, 16'hffff, 16'h0000);
        t0 = cyc + 1;
        @(posedge clk);
        clear_p4();
        while (scrub_open && cyc - t0 < 4000) begin
          @(posedge clk);
          clear_p4();
          trk = pick_free(trk_busy, 64);
          if (!lld_p3_busy && trk >= 0)
            issue_read(4 * ($urandom % 3), $urandom % 16, trk, DST_BUF, 0, 0, 0, 0);
        end
        @(posedge clk);
        clear_p4();
        $display("scrub pass of 16 ways under load: %0d cycles, %0d reads meanwhile", cyc - t0,
                 reads_done - reads0);
        if (scrub_open) fail("scrub pass under load did not end in 4,000 cycles");
        else if (cyc - t0 > 74 * 16 + 16)
          fail($sformatf("scrub pass under load took %0d cycles", cyc - t0));
        if ((reads_done - reads0) * 2 < (cyc - t0) * 3 / 4)
          fail($sformatf(
               "only %0d reads in %0d cycles of a scrub pass", reads_done - reads0, cyc - t0));
        wait_idle();
      end

      // A demand read rewrites an uncorrectable chunk of a dirty line poisoned with good check
      // bits, so the next read finds no error
      ue0 = ue_seen;
      flip(14, 3, 0, 1 * 73 + 20);
      flip(14, 3, 0, 1 * 73 + 21);
      single_read(14, 3, DST_BUF, 1, 0, 4'b0010, 4'b0000);
      repeat (4) @(posedge clk);
      if (ue_seen != ue0 + 1) fail($sformatf("dirty UE read: %0d events", ue_seen - ue0));
      if (peek(14, 3, 0) [1*73+64] !== 1'b1) fail("dirty UE chunk not rewritten poisoned");
      single_read(14, 3, DST_BUF, 1, 0, 4'b0010, 4'b0000);
      if (ue_seen != ue0 + 1) fail("dirty UE chunk rewritten with bad check bits");

      // A clean bad beat found by the scrubber and then by a demand read is reported once, and
      // the other way round too; the scrubber still asks for the drop
      ue0 = ue_seen;
      flip(15, 5, 1, 3 * 73 + 7);
      flip(15, 5, 1, 3 * 73 + 8);
      @(posedge clk);
      scrub_cmd(15, 16'h0020, 16'h0000);
      @(posedge clk);
      clear_p4();
      scrub_wait();
      repeat (4) @(posedge clk);
      if (ue_seen != ue0 + 1)
        fail($sformatf("clean UE by the scrubber: %0d events", ue_seen - ue0));
      if (scrub_drop != 16'h0020) fail($sformatf("clean UE drop %h", scrub_drop));
      single_read(15, 5, DST_EGR, 0, 1, 0, 0);
      if (ue_seen != ue0 + 1) fail("clean UE found by the scrubber was reported again by a read");

      flip(15, 6, 0, 0 * 73 + 50);
      flip(15, 6, 0, 0 * 73 + 51);
      single_read(15, 6, DST_BUF, 0, 1, 0, 0);
      if (ue_seen != ue0 + 2) fail("clean UE by a demand read not reported");
      @(posedge clk);
      scrub_cmd(15, 16'h0040, 16'h0000);
      @(posedge clk);
      clear_p4();
      scrub_wait();
      repeat (4) @(posedge clk);
      if (ue_seen != ue0 + 2) fail("clean UE found by a read was reported again by the scrubber");
      if (scrub_drop != 16'h0040) fail($sformatf("clean UE drop after a read %h", scrub_drop));

      // A fill of the row ends the memory of it, so a new error there counts again
      fill_way(15, 6, 51);
      flip(15, 6, 0, 0 * 73 + 50);
      flip(15, 6, 0, 0 * 73 + 51);
      single_read(15, 6, DST_BUF, 0, 1, 0, 0);
      if (ue_seen != ue0 + 3) fail("clean UE after a fill of its row not reported");

      // Only the last four bad clean beats are kept, so the oldest counts again
      ue0 = ue_seen;
      for (int w = 8; w < 12; w++) begin
        flip(13, w, 0, 2 * 73 + 30);
        flip(13, w, 0, 2 * 73 + 31);
        single_read(13, w, DST_BUF, 0, 1, 0, 0);
      end
      single_read(15, 5, DST_BUF, 0, 1, 0, 0);
      if (ue_seen != ue0 + 5) fail($sformatf("five clean UE beats gave %0d events", ue_seen - ue0));
      $display("scrub: %0d passes in all", scrub_passes);

      // Uncorrectable beats of dirty lines found by the scrubber and by demand reads close
      // together on one bank. The demand line is bad in both beats and two more reads of the
      // bank follow it, so its write-backs meet a busy bank. Every bad beat is written back
      // poisoned, counted once and logged once, in every order of scrub and demand read.
      for (int d = 0; d < 6; d++) begin
        int scrub_way;
        int rd_way;
        int next_ue;
        scrub_way = 2 + d;
        rd_way = 8 + d;
        ue0 = ue_seen;
        ue_log.delete();
        flip(4, scrub_way, d % 2, 1 * 73 + 5 + d);
        flip(4, scrub_way, d % 2, 1 * 73 + 40 + d);
        flip(8, rd_way, 0, 2 * 73 + 3 + d);
        flip(8, rd_way, 0, 2 * 73 + 33 + d);
        flip(8, rd_way, 1, 3 * 73 + 9 + d);
        flip(8, rd_way, 1, 3 * 73 + 50 + d);
        @(posedge clk);
        if (d < 3) begin
          scrub_cmd(4, 16'd1 << scrub_way, 16'd1 << scrub_way);
          @(posedge clk);
          clear_p4();
          repeat (d) @(posedge clk);
        end
        issue_read(8, rd_way, 20, DST_BUF, 1, 0, 4'b0100, 4'b1000);
        @(posedge clk);
        issue_read(0, 1, 21, DST_BUF, 1, 0, 0, 0);
        @(posedge clk);
        issue_read(12, 2, 22, DST_BUF, 1, 0, 0, 0);
        @(posedge clk);
        clear_p4();
        if (d >= 3) begin
          repeat (d - 3) @(posedge clk);
          scrub_cmd(4, 16'd1 << scrub_way, 16'd1 << scrub_way);
          @(posedge clk);
          clear_p4();
        end
        scrub_wait();
        wait_idle();
        repeat (8) @(posedge clk);
        if (ue_seen != ue0 + 3)
          fail($sformatf("round %0d: %0d uncorrectable events, expected 3", d, ue_seen - ue0));
        next_ue = 4 * 256 + scrub_way * 16 + (d % 2) * 4 + 1;
        foreach (ue_log[i]) if (ue_log[i] == next_ue) next_ue = -1;
        if (next_ue >= 0) fail($sformatf("round %0d: scrub UE not logged", d));
        for (int b = 0; b < 2; b++) begin
          next_ue = 8 * 256 + rd_way * 16 + b * 4 + 2 + b;
          foreach (ue_log[i]) if (ue_log[i] == next_ue) next_ue = -1;
          if (next_ue >= 0) fail($sformatf("round %0d: demand UE of beat %0d not logged", d, b));
        end
        if (ue_log.size() != 3)
          fail($sformatf("round %0d: %0d UE log records, expected 3", d, ue_log.size()));
        if (peek(4, scrub_way, d % 2) [1*73+64] !== 1'b1)
          fail($sformatf("round %0d: scrub UE chunk not written back poisoned", d));
        if (peek(8, rd_way, 0) [2*73+64] !== 1'b1 || peek(8, rd_way, 1) [3*73+64] !== 1'b1)
          fail($sformatf("round %0d: demand UE chunk not written back poisoned", d));
        single_read(8, rd_way, DST_BUF, 1, 0, 4'b0100, 4'b1000);
        single_read(4, scrub_way, DST_BUF, 1, 0, d % 2 ? 4'b0000 : 4'b0010,
                    d % 2 ? 4'b0010 : 4'b0000);
        if (ue_seen != ue0 + 3)
          fail($sformatf("round %0d: rewritten beats reported again (%0d events)", d, ue_seen - ue0
               ));
      end

      // A demand read and a scrub read of the same bad beat of a dirty line, close enough that
      // the second read comes before the first one's write-back: one event, one record
      for (int d = 0; d < 8; d++) begin
        int w;
        w   = 8 + d;
        ue0 = ue_seen;
        ue_log.delete();
        flip(0, w, 0, 2 * 73 + 10 + d);
        flip(0, w, 0, 2 * 73 + 20 + d);
        @(posedge clk);
        if (d < 4) begin
          issue_read(0, w, 30, DST_BUF, 1, 0, 4'b0100, 4'b0000);
          @(posedge clk);
          clear_p4();
          repeat (d) @(posedge clk);
          scrub_cmd(0, 16'd1 << w, 16'd1 << w);
          @(posedge clk);
          clear_p4();
        end else begin
          scrub_cmd(0, 16'd1 << w, 16'd1 << w);
          @(posedge clk);
          clear_p4();
          repeat (d - 4) @(posedge clk);
          issue_read(0, w, 30, DST_BUF, 1, 0, 4'b0100, 4'b0000);
          @(posedge clk);
          clear_p4();
        end
        scrub_wait();
        wait_idle();
        repeat (8) @(posedge clk);
        if (ue_seen != ue0 + 1)
          fail($sformatf("repeat read %0d: %0d uncorrectable events, expected 1", d, ue_seen - ue0
               ));
        if (ue_log.size() != 1 || ue_log[0] != 0 * 256 + w * 16 + 2)
          fail($sformatf("repeat read %0d: %0d UE log records", d, ue_log.size()));
        single_read(0, w, DST_BUF, 1, 0, 4'b0100, 4'b0000);
        if (ue_seen != ue0 + 1) fail($sformatf("repeat read %0d: beat not rewritten", d));
      end
    end

    $display("line buffer hold high in %0d cycles", hold_seen);
    if (hold_seen == 0) fail("the line buffer hold was never raised");
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "tb_lld");
    end
  end

  initial begin
    #2000000;
    $display("TEST FAILED: timeout");
    $fatal(1, "tb_lld timeout");
  end

endmodule
