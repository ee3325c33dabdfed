// Unit testbench for the memory interface
module tb_mem;

  localparam SET_W = 4;
  localparam [4:0] SLICE = 5'd3;
  localparam [1:0] DST_EGR = 2'd0;
  localparam [1:0] DST_BUF = 2'd1;
  localparam [1:0] DST_WQ = 2'd2;
  localparam EV_AXI_RERR = 21;
  localparam EV_AXI_BERR = 22;
  localparam EV_AXI_LATE = 23;
  localparam EV_UNCONTAINED = 29;
  localparam LINE_POOL = 16;
  localparam [2:0] ST_I = 3'd0;
  localparam [2:0] ST_SC = 3'd1;
  localparam [2:0] ST_UC = 3'd2;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = !clk;

  // DUT ports
  wire [5:0] axi_awid;
  wire [47:0] axi_awaddr;
  wire [7:0] axi_awlen;
  wire [2:0] axi_awsize;
  wire [1:0] axi_awburst;
  wire axi_awvalid;
  reg axi_awready = 0;
  wire [255:0] axi_wdata;
  wire [31:0] axi_wstrb;
  wire axi_wlast;
  wire [3:0] axi_wuser;
  wire axi_wvalid;
  reg axi_wready = 0;
  reg [5:0] axi_bid = 0;
  reg [1:0] axi_bresp = 0;
  reg axi_bvalid = 0;
  wire axi_bready;
  wire [5:0] axi_arid;
  wire [47:0] axi_araddr;
  wire [7:0] axi_arlen;
  wire [2:0] axi_arsize;
  wire [1:0] axi_arburst;
  wire axi_arvalid;
  reg axi_arready = 0;
  reg [5:0] axi_rid = 0;
  reg [255:0] axi_rdata = 0;
  reg [1:0] axi_rresp = 0;
  reg axi_rlast = 0;
  reg [3:0] axi_ruser = 0;
  reg axi_rvalid = 0;
  wire axi_rready;
  reg dir_p4_mem_rd_valid = 0;
  reg [41:0] dir_p4_mem_rd_line = 0;
  reg [5:0] dir_p4_mem_rd_trk = 0;
  reg [1:0] dir_p4_mem_rd_dst = 0;
  reg trk_cmp_hdr_valid = 0;
  reg [5:0] trk_cmp_hdr_trk = 0;
  reg [2:0] trk_cmp_hdr_resp = 0;
  reg dir_p4_wq_valid = 0;
  reg [41:0] dir_p4_wq_line = 0;
  reg dir_p4_wq_src_llc = 0;
  reg [SET_W-1:0] dir_p4_wq_set = 0;
  reg [3:0] dir_p4_wq_way = 0;
  reg [6:0] dir_p4_wq_buf = 0;
  reg dir_p4_wq_notify = 0;
  reg [5:0] dir_p4_wq_trk = 0;
  reg trk_free_valid = 0;
  reg [5:0] trk_free_idx = 0;
  reg lld_rtn_valid = 0;
  reg [1:0] lld_rtn_dst = 0;
  reg [6:0] lld_rtn_idx = 0;
  reg lld_rtn_beat = 0;
  reg lld_rtn_last = 0;
  reg [255:0] lld_rtn_data = 0;
  reg [3:0] lld_rtn_poison = 0;
  reg trk_mem_detach_valid = 0;
  reg [5:0] trk_mem_detach_trk = 0;
  reg dbuf_mem_rd_ready = 0;
  reg [255:0] dbuf_rd_data = 0;
  reg [31:0] dbuf_rd_be = 0;
  reg [3:0] dbuf_rd_poison = 0;
  reg dbuf_mem_rd_rvalid = 0;
  reg dbuf_mem_rtn_ready = 0;
  reg cmp_mem_rtn_ready = 0;
  wire trk_mem_p0_gnt;
  reg lld_mem_rd_valid = 0;
  reg [4:0] lld_mem_rd_slot = 0;
  reg lld_mem_rd_beat = 0;
  reg dir_p4_restore_drop_valid = 0;
  reg [4:0] dir_p4_restore_drop_slot = 0;
  wire mem_lld_rd_ready;
  wire mem_lld_rd_rvalid;
  wire [255:0] mem_lld_rd_data;
  wire [3:0] mem_lld_rd_poison;
  wire mem_p3_wq_full;
  wire mem_p3_wq_match;
  wire [4:0] mem_wq_slot_next;
  wire mem_rtn_valid;
  wire [1:0] mem_rtn_dst;
  wire [5:0] mem_rtn_trk;
  wire mem_rtn_beat;
  wire mem_rtn_last;
  wire [255:0] mem_rtn_data;
  wire [3:0] mem_rtn_poison;
  wire mem_rtn_served;
  wire [5:0] mem_rtn_rid;
  wire [1:0] mem_rtn_rresp;
  wire [41:0] mem_rtn_line;
  wire mem_trk_rd_done_valid;
  wire [5:0] mem_trk_rd_done_trk;
  wire mem_trk_rd_done_poison;
  wire mem_trk_rd_taken_valid;
  wire [5:0] mem_trk_rd_taken_trk;
  wire [1:0] mem_cmp_rtn_valid;
  wire [11:0] mem_cmp_rtn_trk;
  wire mem_trk_rd_dirty_valid;
  wire [5:0] mem_trk_rd_dirty_trk;
  wire mem_trk_wr_done_valid;
  wire [5:0] mem_trk_wr_done_trk;
  wire mem_trk_wr_done_err;
  wire mem_dbuf_rd_valid;
  wire [6:0] mem_dbuf_rd_buf;
  wire mem_dbuf_rd_beat;
  wire mem_p0_req_valid;
  wire [4:0] mem_p0_req_slot;
  wire [36:0] mem_p0_req_sla;
  wire mem_ev_valid;
  wire [4:0] mem_ev_class;
  wire [47:0] mem_ev_addr;
  wire [6:0] mem_ev_node;
  wire [15:0] mem_ev_info;
  wire [31:0] mem_ev_cnt;
  wire mem_perf_rd;
  wire mem_perf_wr;

  vh_mem #(
      .SET_W(SET_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .strap_slice_idx(SLICE),
      .dir_init_done(rst_n),
      .dir_p1_sla(37'd0),
      .axi_awid(axi_awid),
      .axi_awaddr(axi_awaddr),
      .axi_awlen(axi_awlen),
      .axi_awsize(axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_wdata(axi_wdata),
      .axi_wstrb(axi_wstrb),
      .axi_wlast(axi_wlast),
      .axi_wuser(axi_wuser),
      .axi_wvalid(axi_wvalid),
      .axi_wready(axi_wready),
      .axi_bid(axi_bid),
      .axi_bresp(axi_bresp),
      .axi_bvalid(axi_bvalid),
      .axi_bready(axi_bready),
      .axi_arid(axi_arid),
      .axi_araddr(axi_araddr),
      .axi_arlen(axi_arlen),
      .axi_arsize(axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_rid(axi_rid),
      .axi_rdata(axi_rdata),
      .axi_rresp(axi_rresp),
      .axi_rlast(axi_rlast),
      .axi_ruser(axi_ruser),
      .axi_rvalid(axi_rvalid),
      .axi_rready(axi_rready),
      .dir_p4_mem_rd_valid(dir_p4_mem_rd_valid),
      .dir_p4_mem_rd_line(dir_p4_mem_rd_line),
      .dir_p4_mem_rd_trk(dir_p4_mem_rd_trk),
      .dir_p4_mem_rd_dst(dir_p4_mem_rd_dst),
      .trk_cmp_hdr_valid(trk_cmp_hdr_valid),
      .trk_cmp_hdr_trk(trk_cmp_hdr_trk),
      .trk_cmp_hdr_resp(trk_cmp_hdr_resp),
      .dir_p4_wq_valid(dir_p4_wq_valid),
      .dir_p4_wq_line(dir_p4_wq_line),
      .dir_p4_wq_src_llc(dir_p4_wq_src_llc),
      .dir_p4_wq_set(dir_p4_wq_set),
      .dir_p4_wq_way(dir_p4_wq_way),
      .dir_p4_wq_buf(dir_p4_wq_buf),
      .dir_p4_wq_notify(dir_p4_wq_notify),
      .dir_p4_wq_trk(dir_p4_wq_trk),
      .trk_free_valid(trk_free_valid),
      .trk_free_idx(trk_free_idx),
      .dir_p4_restore_drop_valid(dir_p4_restore_drop_valid),
      .dir_p4_restore_drop_slot(dir_p4_restore_drop_slot),
      .lld_rtn_valid(lld_rtn_valid),
      .lld_rtn_dst(lld_rtn_dst),
      .lld_rtn_idx(lld_rtn_idx),
      .lld_rtn_beat(lld_rtn_beat),
      .lld_rtn_last(lld_rtn_last),
      .lld_rtn_data(lld_rtn_data),
      .lld_rtn_poison(lld_rtn_poison),
      .trk_mem_detach_valid(trk_mem_detach_valid),
      .trk_mem_detach_trk(trk_mem_detach_trk),
      .dbuf_mem_rd_ready(dbuf_mem_rd_ready),
      .dbuf_rd_data(dbuf_rd_data),
      .dbuf_rd_be(dbuf_rd_be),
      .dbuf_rd_poison(dbuf_rd_poison),
      .dbuf_mem_rd_rvalid(dbuf_mem_rd_rvalid),
      .dbuf_mem_rtn_ready(dbuf_mem_rtn_ready),
      .cmp_mem_rtn_ready(cmp_mem_rtn_ready),
      .trk_mem_p0_gnt(trk_mem_p0_gnt),
      .lld_mem_rd_valid(lld_mem_rd_valid),
      .lld_mem_rd_slot(lld_mem_rd_slot),
      .lld_mem_rd_beat(lld_mem_rd_beat),
      .mem_lld_rd_ready(mem_lld_rd_ready),
      .mem_lld_rd_rvalid(mem_lld_rd_rvalid),
      .mem_lld_rd_data(mem_lld_rd_data),
      .mem_lld_rd_poison(mem_lld_rd_poison),
      .mem_p3_wq_full(mem_p3_wq_full),
      .mem_p3_wq_match(mem_p3_wq_match),
      .mem_wq_slot_next(mem_wq_slot_next),
      .mem_rtn_valid(mem_rtn_valid),
      .mem_rtn_dst(mem_rtn_dst),
      .mem_rtn_trk(mem_rtn_trk),
      .mem_rtn_beat(mem_rtn_beat),
      .mem_rtn_last(mem_rtn_last),
      .mem_rtn_data(mem_rtn_data),
      .mem_rtn_poison(mem_rtn_poison),
      .mem_rtn_served(mem_rtn_served),
      .mem_rtn_rid(mem_rtn_rid),
      .mem_rtn_rresp(mem_rtn_rresp),
      .mem_rtn_line(mem_rtn_line),
      .mem_trk_rd_done_valid(mem_trk_rd_done_valid),
      .mem_trk_rd_done_trk(mem_trk_rd_done_trk),
      .mem_trk_rd_done_poison(mem_trk_rd_done_poison),
      .mem_trk_rd_taken_valid(mem_trk_rd_taken_valid),
      .mem_trk_rd_taken_trk(mem_trk_rd_taken_trk),
      .mem_cmp_rtn_valid(mem_cmp_rtn_valid),
      .mem_cmp_rtn_trk(mem_cmp_rtn_trk),
      .mem_trk_rd_dirty_valid(mem_trk_rd_dirty_valid),
      .mem_trk_rd_dirty_trk(mem_trk_rd_dirty_trk),
      .mem_trk_wr_done_valid(mem_trk_wr_done_valid),
      .mem_trk_wr_done_trk(mem_trk_wr_done_trk),
      .mem_trk_wr_done_err(mem_trk_wr_done_err),
      .mem_dbuf_rd_valid(mem_dbuf_rd_valid),
      .mem_dbuf_rd_buf(mem_dbuf_rd_buf),
      .mem_dbuf_rd_beat(mem_dbuf_rd_beat),
      .mem_p0_req_valid(mem_p0_req_valid),
      .mem_p0_req_slot(mem_p0_req_slot),
      .mem_p0_req_sla(mem_p0_req_sla),
      .mem_ev_valid(mem_ev_valid),
      .mem_ev_class(mem_ev_class),
      .mem_ev_addr(mem_ev_addr),
      .mem_ev_node(mem_ev_node),
      .mem_ev_info(mem_ev_info),
      .mem_ev_cnt(mem_ev_cnt),
      .mem_perf_rd(mem_perf_rd),
      .mem_perf_wr(mem_perf_wr)
  );

  int cyc = 0;
  int errors = 0;
  always @(posedge clk) cyc <= cyc + 1;

  task automatic fail(input string msg);
    $display("ERROR at cycle %0d: %s", cyc, msg);
    errors++;
  endtask

  // Address helpers, written from the slice hash definition
  function automatic [4:0] fold(input [36:0] sla);
    reg [39:0] padded;
    fold   = 5'd0;
    padded = {3'b000, sla};
    for (int k = 0; k < 8; k++) fold ^= padded[k*5+:5];
  endfunction

  function automatic [41:0] line_of(input [36:0] sla);
    line_of = {sla, SLICE ^ fold(sla)};
  endfunction

  function automatic [255:0] init_data(input [41:0] line, input int beat);
    init_data = {8{line[31:0] ^ (32'h9e37_79b9 * (beat + 1))}};
  endfunction

  function automatic [255:0] rand_data();
    rand_data = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
  endfunction

  // Reference: every write and read the pipeline issued
  typedef struct {
    reg [41:0] line;
    reg [255:0] data[2];
    reg [3:0] psn[2];
    bit src_llc;
    bit notify;
    int trk;
    int buf_idx;
    int slot;
    int status;  // 0 waiting for B, 1 okay, 2 error
  } wrec_t;
  wrec_t wrec[$];
  int slot_rec[32];
  int line_last_write[longint];
  bit line_retired[longint];
  bit line_reading[longint];
  int line_restore_at[longint];
  bit served_wid[int];
  bit taken_wid[int];
  bit restored_wid[int];
  int restore_cyc[int];

  typedef struct {
    reg [41:0] line;
    int wid;
    reg [1:0] dst;
    int beats;
    bit psn_any;
    int dirty_cyc;
    int issued;
    bit uc;
  } rrec_t;
  rrec_t rrec[int];
  bit trk_busy[64];
  int trk_quiet[64];
  // A tracker whose write is done frees a little later, and the failed slot waits for that
  int free_due[int];
  bit buf_busy[64];
  reg [255:0] buf_data[64][2];
  reg [3:0] buf_psn[64][2];
  reg [36:0] sla_pool[LINE_POOL];

  int n_reads = 0;
  int n_writes = 0;
  int n_berr = 0;
  int n_rerr = 0;
  int n_served = 0;
  int n_taken = 0;
  int n_restore = 0;
  int n_restore_drop = 0;
  int n_restore_buffer = 0;
  int n_served_buffer = 0;
  int n_clash = 0;
  int n_detach = 0;
  int n_detach_taken = 0;
  int detach_wid[64];
  int detach_cyc[64];
  int ev_berr = 0;
  int ev_unc = 0;
  int ev_rerr = 0;
  int ev_late = 0;

  // AXI memory model
  typedef struct {
    reg [255:0] d[2];
    reg [3:0]   p[2];
  } mline_t;
  mline_t store[longint];

  function automatic mline_t mem_get(input [41:0] line);
    mline_t m;
    if (store.exists(line)) return store[line];
    for (int b = 0; b < 2; b++) begin
      m.d[b] = init_data(line, b);
      m.p[b] = 4'h0;
    end
    return m;
  endfunction

  typedef struct {
    int id;
    reg [41:0] line;
    mline_t val;
    int beat;
    int ready_at;
  } rpend_t;
  rpend_t rpend[$];
  bit rerr_flag[longint][2];

  typedef struct {
    int id;
    reg [41:0] line;
  } aw_t;
  aw_t aw_q[$];
  typedef struct {
    int id;
    reg [41:0] line;
    mline_t val;
    int ready_at;
  } wpend_t;
  wpend_t wpend[$];
  mline_t w_cur;
  bit rresp_forced = 0;
  bit rresp_force[2];
  int w_beat_cnt = 0;
  int r_cur = -1;
  int b_cur = -1;

  always @(posedge clk) begin
    axi_arready <= ($urandom % 3) != 0;
    axi_awready <= ($urandom % 3) != 0;
    axi_wready  <= ($urandom % 4) != 0;

    if (axi_arvalid && axi_arready) begin
      rpend_t r;
      r.id = axi_arid;
      r.line = axi_araddr[47:6];
      r.val = mem_get(r.line);
      r.beat = 0;
      r.ready_at = cyc + 4 + ($urandom % 40);
      rpend.push_back(r);
    end

    if (axi_awvalid && axi_awready) begin
      aw_t a;
      a.id   = axi_awid;
      a.line = axi_awaddr[47:6];
      aw_q.push_back(a);
      if (slot_rec[axi_awid] < 0) fail("AW for a slot with no write");
      else if (wrec[slot_rec[axi_awid]].line != a.line) fail("AW line does not match its slot");
    end

    if (axi_wvalid && axi_wready) begin
      if (aw_q.size() == 0) fail("W beat before its AW");
      else begin
        w_cur.d[w_beat_cnt] = axi_wdata;
        w_cur.p[w_beat_cnt] = axi_wuser;
        if (axi_wlast != (w_beat_cnt == 1)) fail("WLAST misplaced");
        if (w_beat_cnt == 1) begin
          wpend_t wp;
          wp.id = aw_q[0].id;
          wp.line = aw_q[0].line;
          wp.val = w_cur;
          wp.ready_at = cyc + 2 + ($urandom % 30);
          wpend.push_back(wp);
          void'(aw_q.pop_front());
          w_beat_cnt = 0;
        end else w_beat_cnt = 1;
      end
    end

    // R: any ready burst may go next, so bursts interleave
    if (axi_rvalid && axi_rready) begin
      rpend[r_cur].beat++;
      if (rpend[r_cur].beat == 2) rpend.delete(r_cur);
      r_cur = -1;
    end
    if (r_cur < 0 || !axi_rvalid) begin
      int cands[$];
      cands.delete();
      for (int i = 0; i < rpend.size(); i++) if (rpend[i].ready_at <= cyc) cands.push_back(i);
      if (cands.size() > 0 && ($urandom % 4) != 0) begin
        bit err;
        r_cur = cands[$urandom%cands.size()];
        err   = rresp_forced ? rresp_force[rpend[r_cur].beat] : (($urandom % 40) == 0);
        axi_rvalid <= 1;
        axi_rid <= rpend[r_cur].id[5:0];
        axi_rdata <= rpend[r_cur].val.d[rpend[r_cur].beat];
        axi_ruser <= rpend[r_cur].val.p[rpend[r_cur].beat];
        axi_rresp <= err ? 2'b10 : 2'b00;
        axi_rlast <= rpend[r_cur].beat == 1;
        if (err) begin
          rerr_flag[rpend[r_cur].line][rpend[r_cur].beat] = 1;
          n_rerr++;
        end
      end else begin
        r_cur = -1;
        axi_rvalid <= 0;
      end
    end

    // B: random order across IDs, some errors
    if (axi_bvalid && axi_bready) begin
      int wid;
      wid = slot_rec[wpend[b_cur].id];
      if (axi_bresp == 2'b00) begin
        store[wpend[b_cur].line] = wpend[b_cur].val;
        wrec[wid].status = 1;
      end else begin
        wrec[wid].status = 2;
        n_berr++;
      end
      wpend.delete(b_cur);
      b_cur = -1;
    end
    if (b_cur < 0 || !axi_bvalid) begin
      int cands[$];
      cands.delete();
      for (int i = 0; i < wpend.size(); i++) if (wpend[i].ready_at <= cyc) cands.push_back(i);
      if (cands.size() > 0) begin
        b_cur = cands[$urandom%cands.size()];
        axi_bvalid <= 1;
        axi_bid <= wpend[b_cur].id[5:0];
        axi_bresp <= (($urandom % 12) == 0) ? 2'b10 : 2'b00;
      end else begin
        b_cur = -1;
        axi_bvalid <= 0;
      end
    end
  end

  // Line buffers read for buffer-sourced writes
  reg bq1_valid = 0;
  reg [6:0] bq1_buf;
  reg bq1_beat;
  always @(posedge clk) begin
    dbuf_mem_rd_ready <= ($urandom % 3) != 0;
    bq1_valid <= mem_dbuf_rd_valid && dbuf_mem_rd_ready;
    bq1_buf <= mem_dbuf_rd_buf;
    bq1_beat <= mem_dbuf_rd_beat;
    dbuf_mem_rd_rvalid <= bq1_valid;
    dbuf_rd_data <= bq1_valid ? buf_data[bq1_buf[5:0]][bq1_beat] : rand_data();
    dbuf_rd_poison <= bq1_valid ? buf_psn[bq1_buf[5:0]][bq1_beat] : 4'($urandom);
    dbuf_rd_be <= '1;
  end

  // A buffer beat and an LLC beat for the write queue in one cycle
  always @(posedge clk)
    if (rst_n && dbuf_mem_rd_rvalid && lld_rtn_valid && lld_rtn_dst == DST_WQ)
      n_clash++;

  // LLC return bus: queued victim beats go out two at a time
  typedef struct {
    int wid;
    int beat;
    reg [255:0] data;
    reg [3:0] psn;
    int at;
  } lbeat_t;
  lbeat_t lq[$];
  always @(posedge clk) begin
    lld_rtn_valid <= 0;
    if (lq.size() > 0 && lq[0].at <= cyc) begin
      lld_rtn_valid <= 1;
      lld_rtn_dst <= DST_WQ;
      lld_rtn_idx <= 7'(wrec[lq[0].wid].slot);
      lld_rtn_beat <= lq[0].beat[0];
      lld_rtn_last <= lq[0].beat == 1;
      lld_rtn_data <= lq[0].data;
      lld_rtn_poison <= lq[0].psn;
      void'(lq.pop_front());
    end else if (($urandom % 10) == 0) begin
      // Beats for other sinks must be ignored
      lld_rtn_valid <= 1;
      lld_rtn_dst   <= ($urandom % 2) ? DST_BUF : DST_EGR;
      lld_rtn_idx   <= 7'($urandom);
      lld_rtn_data  <= rand_data();
    end
  end

  // Sinks
  bit sink_hold = 0;
  always @(posedge clk) begin
    cmp_mem_rtn_ready  <= !sink_hold && (($urandom % 3) != 0);
    dbuf_mem_rtn_ready <= !sink_hold && (($urandom % 4) != 0);
  end

  // Every R beat taken is delivered or logged as late exactly once, with its own RID, RRESP,
  // RLAST and line. A late event that loses the log to a write-queue event is only counted,
  // so its beat stays open until its read slot is used again. That beat must belong to a
  // read whose tracker was detached after its AR, and it uses up one counted late event.
  typedef struct {
    reg [1:0]  rresp;
    reg [41:0] line;
    int        trk;
    int        ar_cyc;
  } rbeat_t;
  rbeat_t rbeat_open[int];
  reg [41:0] ar_line_of[64];
  int ar_cyc_of[64];
  reg [41:0] detached_line[64];
  int late_logged = 0;
  int late_unlogged = 0;
  int late_unclaimed = 0;
  int served_late = 0;

  function automatic int rbeat_key(input [5:0] rid, input bit beat);
    rbeat_key = rid * 2 + beat;
  endfunction

  always @(posedge clk) begin
    if (rst_n && axi_rvalid && axi_rready) begin
      rbeat_t b;
      int k;
      k = rbeat_key(axi_rid, axi_rlast);
      if (rbeat_open.exists(k)) begin
        if (late_unclaimed > 0 && trk_quiet[rbeat_open[k].trk] >= rbeat_open[k].ar_cyc)
          late_unclaimed--;
        else fail($sformatf("R beat %0d taken twice", k));
      end
      b.rresp = axi_rresp;
      b.line = ar_line_of[axi_rid];
      b.trk = dut.u_slots.read_slot_trk[axi_rid];
      b.ar_cyc = ar_cyc_of[axi_rid];
      rbeat_open[k] = b;
    end
    if (rst_n && mem_rtn_valid && !mem_rtn_served
        && ((mem_rtn_dst == DST_EGR) ? cmp_mem_rtn_ready : dbuf_mem_rtn_ready)) begin
      int k;
      k = rbeat_key(mem_rtn_rid, mem_rtn_beat);
      if (!rbeat_open.exists(k)) fail($sformatf("delivered beat %0d was never taken", k));
      else begin
        if (rbeat_open[k].rresp != mem_rtn_rresp) fail("RRESP of a delivered beat");
        if (rbeat_open[k].line != mem_rtn_line) fail("line of a delivered beat");
        rbeat_open.delete(k);
      end
    end
    if (rst_n && mem_ev_valid && mem_ev_class == 5'(EV_AXI_LATE)) begin
      if (!mem_ev_cnt[EV_AXI_LATE]) fail("late beat logged but not counted");
      if (mem_ev_info[0]) begin
        served_late++;
        if (mem_ev_addr[47:6] != detached_line[mem_ev_info[15:10]])
          fail($sformatf("served late beat address %h", mem_ev_addr));
      end else begin
        int k;
        k = rbeat_key(mem_ev_info[9:4], mem_ev_info[1]);
        if (!rbeat_open.exists(k)) fail($sformatf("late record for beat %0d never taken", k));
        else begin
          if (rbeat_open[k].rresp != mem_ev_info[3:2])
            fail($sformatf(
                 "late record RRESP %0d, beat had %0d", mem_ev_info[3:2], rbeat_open[k].rresp));
          if (rbeat_open[k].trk != mem_ev_info[15:10]) fail("late record tracker");
          if (rbeat_open[k].line != mem_ev_addr[47:6]) fail("late record address");
          rbeat_open.delete(k);
        end
        late_logged++;
      end
    end else if (rst_n && mem_ev_cnt[EV_AXI_LATE]) begin
      late_unlogged++;
      late_unclaimed++;
    end
  end

  // A read streamed to the requester is complete once its last beat is in the return queue,
  // and it retires here once that report has come and both beats have left. A streamed read
  // that is detached keeps the beats that R gave it earlier, so they may still leave.
  bit egr_taken[64];
  bit detached_egr[64];
  bit late_rounds = 0;

  function automatic void finish_egr(input int t);
    if (!(egr_taken[t] && rrec[t].beats == 2)) return;
    if (rrec[t].dirty_cyc >= 0) begin
      retire(rrec[t].line);
      taken_wid[rrec[t].wid] = 1;
      n_taken++;
    end
    line_reading.delete(rrec[t].line);
    rrec.delete(t);
    trk_busy[t]  = 0;
    egr_taken[t] = 0;
    n_reads++;
  endfunction

  always @(posedge clk) begin
    if (rst_n && dir_p4_mem_rd_valid) begin
      egr_taken[dir_p4_mem_rd_trk] = 0;
      detached_egr[dir_p4_mem_rd_trk] = 0;
    end
    if (rst_n && mem_trk_rd_taken_valid) begin
      int t;
      t = mem_trk_rd_taken_trk;
      if (!rrec.exists(t)) begin
        if (cyc - trk_quiet[t] > 4 && !late_rounds) fail("streamed read taken with no read");
      end else begin
        if (rrec[t].dst != DST_EGR) fail("buffer read reported as streamed");
        if (egr_taken[t]) fail("streamed read taken twice");
        egr_taken[t] = 1;
        finish_egr(t);
      end
    end
    if (rst_n && mem_trk_rd_done_valid && rrec.exists(
            mem_trk_rd_done_trk
        ) && rrec[mem_trk_rd_done_trk].dst == DST_EGR)
      fail("streamed read reported done");
  end

  // Read returns
  always @(posedge clk) begin
    if (rst_n && mem_trk_rd_dirty_valid) begin
      int t;
      t = mem_trk_rd_dirty_trk;
      if (rrec.exists(t)) rrec[t].dirty_cyc = cyc;
      else if (detach_wid[t] >= 0 && cyc - detach_cyc[t] <= 2) begin
        // A UC read detached while it waits on its write takes the line there and then
        taken_wid[detach_wid[t]] = 1;
        detach_wid[t] = -1;
        n_detach_taken++;
      end else fail($sformatf("dirty notice for trk %0d, which has no read", t));
    end
    if (rst_n && mem_rtn_valid && ((mem_rtn_dst == DST_EGR) ? cmp_mem_rtn_ready : dbuf_mem_rtn_ready)) begin
      int t;
      t = mem_rtn_trk;
      if (!rrec.exists(t)) begin
        if (cyc - trk_quiet[t] > (detached_egr[t] ? 40 : 4))
          fail($sformatf("beat for tracker %0d with no read", t));
      end else begin
        rrec_t r;
        reg [255:0] ed;
        reg [3:0] ep;
        bit served;
        bit rerr;
        r = rrec[t];
        served = 0;
        if (r.wid < 0) begin
          ed = init_data(r.line, mem_rtn_beat);
          ep = 4'h0;
          if (store.exists(r.line)) fail("reference lost a write");
        end else if (wrec[r.wid].status == 0) begin
          fail($sformatf("read of line %h returned before its older write's B", r.line));
          ed = 'x;
          ep = 'x;
        end else if (wrec[r.wid].status == 1) begin
          ed = wrec[r.wid].data[mem_rtn_beat];
          ep = wrec[r.wid].psn[mem_rtn_beat];
        end else begin
          // A held read gets the written data with every chunk poisoned, whichever the source
          served = 1;
          ed = wrec[r.wid].data[mem_rtn_beat];
          ep = 4'hf;
        end
        rerr = !served && rerr_flag.exists(r.line) && rerr_flag[r.line][mem_rtn_beat];
        if (rerr) begin
          rerr_flag[r.line][mem_rtn_beat] = 0;
          ep = 4'hf;
        end
        if (mem_rtn_dst != r.dst) fail("return destination");
        if (mem_rtn_beat != r.beats[0]) fail("beat order");
        if (mem_rtn_last != mem_rtn_beat) fail("last flag");
        if (!rerr && mem_rtn_data != ed)
          fail($sformatf(
               "data mismatch trk %0d line %h beat %0d served %0d", t, r.line, mem_rtn_beat, served
               ));
        if (mem_rtn_poison != ep)
          fail($sformatf("poison %h expected %h trk %0d", mem_rtn_poison, ep, t));
        // Only a read granted UC to the egress takes the failed line, and not once its restore
        // pass has been granted
        if (served && take_expected(r)) begin
          if (r.dirty_cyc < 0 || cyc - r.dirty_cyc < 2)
            fail("served UC read without dirty notice first");
        end else if (r.dirty_cyc >= 0) begin
          fail($sformatf("dirty notice for trk %0d, which cannot take the line", t));
        end
        if (served) served_wid[r.wid] = 1;
        if (served && !wrec[r.wid].src_llc) n_served_buffer++;
        if (served && mem_rtn_beat == 0) n_served++;
        rrec[t].beats++;
        rrec[t].psn_any |= |mem_rtn_poison;
        if (r.dst == DST_EGR) finish_egr(t);
      end
    end
    if (rst_n && mem_trk_rd_done_valid) begin
      int t;
      t = mem_trk_rd_done_trk;
      if (!rrec.exists(t)) begin
        if (cyc - trk_quiet[t] > 4) fail("read done with no read");
      end else begin
        if (rrec[t].beats != 2) fail("read done before both beats");
        if (mem_trk_rd_done_poison != rrec[t].psn_any) fail("read done poison flag");
        // A requester that took the line owns the only dirty copy, so memory is never read for
        // it again
        if (rrec[t].dirty_cyc >= 0) begin
          retire(rrec[t].line);
          taken_wid[rrec[t].wid] = 1;
          n_taken++;
        end
        line_reading.delete(rrec[t].line);
        rrec.delete(t);
        trk_busy[t] = 0;
        n_reads++;
      end
    end
    if (rst_n && mem_trk_wr_done_valid) begin
      int found;
      found = -1;
      for (int i = 0; i < wrec.size(); i++)
      if (wrec[i].notify && wrec[i].trk == mem_trk_wr_done_trk && wrec[i].status != 0 && wrec[i].trk >= 0)
        found = i;
      if (found < 0) fail("write done with no finished write");
      else begin
        if (mem_trk_wr_done_err != (wrec[found].status == 2)) fail("write done error flag");
        wrec[found].trk = -1;
        if (!wrec[found].src_llc) buf_busy[wrec[found].buf_idx] = 0;
        free_due[mem_trk_wr_done_trk] = cyc + 1 + $urandom % 24;
      end
    end
    if (rst_n) begin
      if (mem_ev_cnt[EV_AXI_BERR]) ev_berr++;
      if (mem_ev_cnt[EV_UNCONTAINED]) ev_unc++;
      if (mem_ev_cnt[EV_AXI_RERR]) ev_rerr++;
      if (mem_ev_cnt[EV_AXI_LATE]) ev_late++;
    end
  end

  // R error events name the line of their read. The slot of a read can be reused before its
  // last beat's event is logged, so the line is kept from the beat. A late record is checked
  // against its own beat above.
  reg [41:0] r_line_of[64];
  always @(posedge clk) begin
    if (axi_arvalid && axi_arready) begin
      ar_line_of[axi_arid] <= axi_araddr[47:6];
      ar_cyc_of[axi_arid]  <= cyc;
    end
    if (axi_rvalid && axi_rready) r_line_of[axi_rid] <= ar_line_of[axi_rid];
    if (rst_n && mem_ev_valid && (mem_ev_class == 5'(EV_AXI_RERR))
        && (mem_ev_addr[47:6] != r_line_of[mem_ev_info[9:4]]))
      fail($sformatf("R event address %h for RID %0d", mem_ev_addr, mem_ev_info[9:4]));
  end

  // Restore passes: grant, then read the slot as the data array would, or drop the pass as
  // the directory does when the line already has a newer owner
  reg gnt_en = 0;
  int rs_slot = -1;
  assign trk_mem_p0_gnt = mem_p0_req_valid && gnt_en && (rs_slot < 0);
  int rs_wait = 0;
  int rs_beat = 0;
  bit rs_drop = 0;
  typedef struct {
    int wid;
    int beat;
    int at;
  } rsq_t;
  rsq_t rs_check[$];
  always @(posedge clk) begin
    gnt_en <= ($urandom % 4) == 0;
    if (rst_n && trk_mem_p0_gnt) begin
      if (rs_slot >= 0) fail("second restore grant while one is open");
      rs_slot = mem_p0_req_slot;
      rs_wait = 3 + $urandom % 10;
      rs_beat = 0;
      rs_drop = ($urandom % 4) == 0;
      if (mem_p0_req_sla != wrec[slot_rec[rs_slot]].line[41:5]) fail("restore line");
      // The pass puts the line back into the LLC at its P4, after which memory is not read
      line_restore_at[wrec[slot_rec[rs_slot]].line] = cyc + 4;
      restored_wid[slot_rec[rs_slot]] = 1;
      restore_cyc[slot_rec[rs_slot]] = cyc;
      if (taken_wid.exists(slot_rec[rs_slot]) || taken_pending(slot_rec[rs_slot]))
        fail("restore of a line that a reader took dirty");
      if (wrec[slot_rec[rs_slot]].status != 2) fail("restore of a write that did not fail");
      n_restore++;
    end
    if (rst_n && lld_mem_rd_valid && mem_lld_rd_ready) begin
      rsq_t c;
      c.wid  = slot_rec[lld_mem_rd_slot];
      c.beat = lld_mem_rd_beat;
      c.at   = cyc + 2;
      rs_check.push_back(c);
      if (lld_mem_rd_beat) begin
        retire(wrec[slot_rec[rs_slot]].line);
        rs_slot = -1;
        lld_mem_rd_valid <= 0;
      end else rs_beat = 1;
    end
    dir_p4_restore_drop_valid <= 0;
    if (rs_slot >= 0) begin
      if (rs_wait > 0) rs_wait--;
      else if (rs_drop) begin
        dir_p4_restore_drop_valid <= 1;
        dir_p4_restore_drop_slot  <= rs_slot[4:0];
        retire(wrec[slot_rec[rs_slot]].line);
        rs_slot = -1;
        n_restore_drop++;
      end else begin
        lld_mem_rd_valid <= 1;
        lld_mem_rd_slot  <= rs_slot[4:0];
        lld_mem_rd_beat  <= rs_beat[0];
      end
    end
    if (rs_check.size() > 0 && rs_check[0].at == cyc && !rst_n) void'(rs_check.pop_front());
    if (rs_check.size() > 0 && rs_check[0].at == cyc) begin
      wrec_t w;
      w = wrec[rs_check[0].wid];
      if (!mem_lld_rd_rvalid) fail("restore data missing");
      if (mem_lld_rd_poison != 4'hf) fail("restore data not poisoned");
      if (mem_lld_rd_data != w.data[rs_check[0].beat])
        fail($sformatf(
             "restore data of write %0d from the %s",
             rs_check[0].wid,
             w.src_llc ? "LLC" : "line buffer"
             ));
      if (!w.src_llc) n_restore_buffer++;
      void'(rs_check.pop_front());
    end
  end

  // Tracker frees, one per cycle
  always @(posedge clk) begin
    int due;
    due = -1;
    foreach (free_due[t]) if (due < 0 && free_due[t] <= cyc) due = t;
    trk_free_valid <= due >= 0;
    if (due >= 0) begin
      trk_free_idx <= 6'(due);
      trk_busy[due] = 0;
      free_due.delete(due);
    end
  end

  function automatic bit take_expected(input rrec_t r);
    if (r.wid < 0 || r.dst != DST_EGR || !r.uc) return 0;
    return !(restore_cyc.exists(r.wid) && restore_cyc[r.wid] <= r.issued);
  endfunction

  function automatic bit taken_pending(input int wid);
    foreach (rrec[t]) if (rrec[t].wid == wid && rrec[t].dirty_cyc >= 0) return 1;
    return 0;
  endfunction

  // A retired line now lives in a cache, so the pool gets a fresh line in its place
  function automatic void retire(input [41:0] line);
    line_retired[line] = 1;
    for (int i = 0; i < LINE_POOL; i++)
    if (line_of(sla_pool[i]) == line) sla_pool[i] = {$urandom, $urandom};
  endfunction

  function automatic bit read_allowed(input int t, input [41:0] line);
    if (trk_busy[t] || cyc - trk_quiet[t] <= 40) return 0;
    if (line_retired.exists(line) || line_reading.exists(line) || line_in_flight(line)) return 0;
    if (line_restore_at.exists(line) && cyc >= line_restore_at[line]) return 0;
    return 1;
  endfunction

  function automatic bit line_in_flight(input [41:0] line);
    foreach (rpend[i]) if (rpend[i].line == line) return 1;
    return 0;
  endfunction

  // Pipeline traffic
  // The slot is the one named in the P4 cycle itself
  int p4_wid = -1;
  always @(posedge clk) begin
    if (dir_p4_wq_valid) begin
      slot_rec[mem_wq_slot_next] = p4_wid;
      wrec[p4_wid].slot = mem_wq_slot_next;
    end
  end

  // Reset under traffic, with the memory path reset alongside. Lines with work in flight are
  // left alone afterwards, and the first cycle after reset already carries a read.
  int resets_done = 0;
  task automatic mid_reset();
    dir_p4_mem_rd_valid <= 0;
    dir_p4_wq_valid <= 0;
    trk_mem_detach_valid <= 0;
    rst_n <= 0;
    for (int n = 0; n < 5; n++) begin
      @(posedge clk);
      if (n > 0 && (axi_arvalid || axi_awvalid || axi_wvalid || axi_bready || axi_rready
          || mem_rtn_valid || mem_p0_req_valid || mem_dbuf_rd_valid || mem_trk_rd_done_valid
          || mem_trk_wr_done_valid || mem_trk_rd_dirty_valid || mem_ev_valid || !mem_p3_wq_full))
        fail("port active during reset");
      if (n == 2) begin
        foreach (wrec[i])
        if (wrec[i].status == 0) begin
          retire(wrec[i].line);
          wrec[i].status = 3;
        end
        // The reset also clears a failed line that waits in the write queue, so memory is
        // older than the reference for that line
        foreach (wrec[i])
        if (wrec[i].status == 2 && line_last_write[wrec[i].line] == i) retire(wrec[i].line);
        foreach (rrec[t]) retire(rrec[t].line);
        foreach (rpend[i]) retire(rpend[i].line);
        rrec.delete();
        rpend.delete();
        wpend.delete();
        aw_q.delete();
        lq.delete();
        rs_check.delete();
        rerr_flag.delete();
        rbeat_open.delete();
        late_unclaimed = 0;
        w_beat_cnt = 0;
        r_cur = -1;
        b_cur = -1;
        rs_slot = -1;
        lld_mem_rd_valid <= 0;
        dir_p4_restore_drop_valid <= 0;
        for (int t = 0; t < 64; t++) begin
          trk_busy[t]   = 0;
          buf_busy[t]   = 0;
          detach_wid[t] = -1;
        end
        free_due.delete();
        foreach (wrec[i]) wrec[i].trk = -1;
        for (int i = 0; i < 32; i++) slot_rec[i] = -1;
        line_reading.delete();
        served_wid.delete();
        taken_wid.delete();
      end
      // Events still in the pipeline when reset hits are lost, so the counts restart here
      if (n == 4) begin
        n_berr = ev_berr;
        n_rerr = ev_rerr;
        ev_unc = ev_berr;
        rbeat_open.delete();
        late_unclaimed = 0;
        rs_check.delete();
      end
    end
    rst_n <= 1;
    resets_done++;
    quiet_after_reset();
  endtask

  // AXI readies stay low after reset while nothing is outstanding
  task automatic quiet_after_reset();
    for (int n = 0; n < 12; n++) begin
      @(posedge clk);
      if (n > 0 && (axi_rready || axi_bready)) fail("AXI ready with nothing outstanding");
    end
  endtask

  task automatic issue_cycle(input int rd_pct, input int wr_pct);
    dir_p4_mem_rd_valid <= 0;
    dir_p4_wq_valid <= 0;
    trk_mem_detach_valid <= 0;

    // Headers of other passes, which must not make a read an owner
    trk_cmp_hdr_valid <= ($urandom % 4) == 0;
    trk_cmp_hdr_trk <= 6'($urandom);
    trk_cmp_hdr_resp <= 3'($urandom);

    // Memory write into the next free slot
    if (($urandom % 100) < wr_pct && !mem_p3_wq_full) begin
      wrec_t w;
      reg [36:0] sla;
      int t;
      int b;
      sla = sla_pool[$urandom%LINE_POOL];
      w.line = line_of(sla);
      if (!line_retired.exists(w.line) && !line_reading.exists(w.line)) begin
        w.src_llc = ($urandom % 2) == 0;
        w.notify = !w.src_llc || ($urandom % 2);
        w.status = 0;
        w.trk = -1;
        w.buf_idx = -1;
        for (int k = 0; k < 2; k++) begin
          w.data[k] = rand_data();
          w.psn[k]  = (($urandom % 5) == 0) ? 4'($urandom) : 4'h0;
        end
        t = $urandom % 64;
        b = $urandom % 64;
        if (w.notify && trk_busy[t]) t = -1;
        if (!w.src_llc && buf_busy[b]) b = -1;
        if ((!w.notify || t >= 0) && (w.src_llc || b >= 0)) begin
          if (w.notify) begin
            w.trk = t;
            trk_busy[t] = 1;
          end
          if (!w.src_llc) begin
            w.buf_idx = b;
            buf_busy[b] = 1;
            buf_data[b][0] = w.data[0];
            buf_data[b][1] = w.data[1];
            buf_psn[b][0] = w.psn[0];
            buf_psn[b][1] = w.psn[1];
          end else begin
            lbeat_t l;
            int at;
            at = cyc + 3 + ($urandom % 6);
            for (int k = 0; k < 2; k++) begin
              l.wid  = wrec.size();
              l.beat = k;
              l.data = w.data[k];
              l.psn  = w.psn[k];
              l.at   = at;
              lq.push_back(l);
            end
          end
          w.slot = -1;
          wrec.push_back(w);
          p4_wid <= wrec.size() - 1;
          line_last_write[w.line] = wrec.size() - 1;
          dir_p4_wq_valid <= 1;
          dir_p4_wq_line <= w.line;
          dir_p4_wq_src_llc <= w.src_llc;
          dir_p4_wq_buf <= 7'(w.buf_idx < 0 ? 0 : w.buf_idx);
          dir_p4_wq_notify <= w.notify;
          dir_p4_wq_trk <= 6'(w.trk < 0 ? 0 : w.trk);
          dir_p4_wq_set <= 4'($urandom);
          dir_p4_wq_way <= 4'($urandom);
          n_writes++;
        end
      end
    end

    // Memory read for a tracker
    if (($urandom % 100) < rd_pct) begin
      reg [36:0] sla;
      reg [41:0] line;
      int t;
      sla = sla_pool[$urandom%LINE_POOL];
      line = line_of(sla);
      t = $urandom % 64;
      if (read_allowed(t, line)) begin
        rrec_t r;
        r.line = line;
        r.wid = line_last_write.exists(line) ? line_last_write[line] : -1;
        r.dst = ($urandom % 2) ? DST_EGR : DST_BUF;
        r.beats = 0;
        r.psn_any = 0;
        r.dirty_cyc = -1;
        r.issued = cyc;
        r.uc = ($urandom % 3) != 0;
        rrec[t] = r;
        trk_busy[t] = 1;
        line_reading[line] = 1;
        dir_p4_mem_rd_valid <= 1;
        dir_p4_mem_rd_line  <= line;
        dir_p4_mem_rd_trk   <= t[5:0];
        dir_p4_mem_rd_dst   <= r.dst;
        // The pass's header goes out in its P4 cycle, except for reads into a buffer
        trk_cmp_hdr_valid   <= (r.dst == DST_EGR) || (($urandom % 2) == 0);
        trk_cmp_hdr_trk     <= t[5:0];
        trk_cmp_hdr_resp    <= r.uc ? ST_UC : (($urandom % 2) ? ST_SC : ST_I);
      end
    end

    // Occasional timeout of a tracker whose read is outstanding
    if (($urandom % 600) == 0 && rrec.size() > 0) begin
      int keys[$];
      int t;
      int held[$];
      foreach (rrec[k]) if (rrec[k].dirty_cyc < 0 && cyc - rrec[k].issued > 10) keys.push_back(k);
      // Half the time a UC read that still waits for the B of its write, if there is one
      foreach (keys[i])
      if (take_expected(rrec[keys[i]]) && wrec[rrec[keys[i]].wid].status == 0)
        held.push_back(keys[i]);
      if (held.size() > 0 && ($urandom % 2)) keys = held;
      if (keys.size() > 0) begin
        t = keys[$urandom%keys.size()];
        trk_mem_detach_valid <= 1;
        trk_mem_detach_trk   <= t[5:0];
        detached_line[t] = rrec[t].line;
        detach_wid[t] = take_expected(rrec[t]) ? rrec[t].wid : -1;
        detach_cyc[t] = cyc;
        detached_egr[t] = rrec[t].dst == DST_EGR;
        egr_taken[t] = 0;
        line_reading.delete(rrec[t].line);
        retire(rrec[t].line);
        rrec.delete(t);
        trk_busy[t]  = 0;
        trk_quiet[t] = cyc + 1;
        n_detach++;
      end
    end
  endtask

  int open_writes;
  initial begin
    for (int i = 0; i < 32; i++) slot_rec[i] = -1;
    for (int i = 0; i < 64; i++) trk_quiet[i] = -100;
    for (int i = 0; i < 64; i++) detach_wid[i] = -1;
    for (int i = 0; i < LINE_POOL; i++) sla_pool[i] = {$urandom, $urandom};
    repeat (3) @(posedge clk);
    rst_n <= 1;
    quiet_after_reset();
    repeat (3) @(posedge clk);

    for (int i = 0; i < 8000; i++) begin
      @(posedge clk);
      if (i == 4000) mid_reset();
      issue_cycle(20, 15);
    end
    @(posedge clk);
    dir_p4_mem_rd_valid <= 0;
    dir_p4_wq_valid <= 0;
    trk_mem_detach_valid <= 0;

    // Drain
    for (int n = 0; n < 5000; n++) begin
      @(posedge clk);
      open_writes = 0;
      foreach (wrec[i]) if (wrec[i].status == 0) open_writes++;
      if (rrec.size() == 0 && open_writes == 0 && rpend.size() == 0 && rs_slot < 0 && lq.size() == 0
          && !mem_p0_req_valid)
        break;
    end
    repeat (50) @(posedge clk);

    $display(
        "reads %0d, writes %0d, B errors %0d, R errors %0d, served %0d, taken %0d, restores %0d (%0d dropped), detaches %0d (%0d took the line)",
        n_reads, n_writes, n_berr, n_rerr, n_served, n_taken, n_restore, n_restore_drop, n_detach,
        n_detach_taken);
    $display("events: BERR %0d, UNCONTAINED %0d, RERR %0d, LATE %0d", ev_berr, ev_unc, ev_rerr,
             ev_late);
    if (rrec.size() != 0) fail($sformatf("%0d reads never completed", rrec.size()));
    if (open_writes != 0) fail($sformatf("%0d writes never acknowledged", open_writes));
    for (int i = 0; i < 32; i++)
    if (dut.u_wq.wq_state[i] != 3'd0)
      fail($sformatf("write-queue slot %0d still held after the drain", i));
    if (n_restore_drop == 0) fail("no restore pass dropped");
    foreach (wrec[i])
    if (wrec[i].notify && wrec[i].trk >= 0) fail($sformatf("write %0d never reported done", i));
    // A served line that no reader took goes back into the LLC
    foreach (served_wid[w])
    if (line_last_write[wrec[w].line] == w && !taken_wid.exists(w) && !restored_wid.exists(w))
      fail($sformatf("served write %0d was neither taken nor restored", w));
    if (ev_berr != n_berr) fail("B error events");
    if (ev_unc != n_berr) fail("uncontained events");
    if (ev_rerr != n_rerr) fail("R error events");
    $display("late beats: %0d logged, %0d served, %0d only counted, %0d open", late_logged,
             served_late, late_unlogged, rbeat_open.size());
    if (rbeat_open.size() > late_unclaimed)
      fail($sformatf("%0d R beats neither delivered nor logged", rbeat_open.size() - late_unclaimed
           ));
    if (ev_late != late_logged + served_late + late_unlogged) fail("late events miscounted");
    rbeat_open.delete();
    late_unclaimed = 0;

    // Beats of a buffer read that wait in the return queue when its tracker times out are
    // dropped and logged one by one with their own RID, RRESP and RLAST. Beats of a streamed
    // read that R gave a few cycles before the timeout still leave.
    late_rounds = 1;
    for (int round = 0; round < 2; round++) begin
      reg [41:0] line;
      int t;
      int taken0;
      int late0;
      int wait_n;
      t = 9 + round;
      line = line_of({$urandom, $urandom});
      late0 = late_logged;
      ev_late = 0;
      sink_hold = 1;
      rresp_forced = 1;
      rresp_force[0] = round;
      rresp_force[1] = !round;
      @(posedge clk);
      dir_p4_mem_rd_valid <= 1;
      dir_p4_mem_rd_line  <= line;
      dir_p4_mem_rd_trk   <= t[5:0];
      dir_p4_mem_rd_dst   <= round ? DST_BUF : DST_EGR;
      trk_cmp_hdr_valid   <= 0;
      @(posedge clk);
      dir_p4_mem_rd_valid <= 0;
      taken0 = rbeat_open.size();
      wait_n = 0;
      while (rbeat_open.size() < taken0 + 2 - round && wait_n < 400) begin
        @(posedge clk);
        wait_n++;
      end
      repeat (round ? 0 : 3) @(posedge clk);
      if (rbeat_open.size() < taken0 + 1) fail($sformatf("round %0d: R beats not taken", round));
      detached_line[t] = line;
      detached_egr[t] = !round;
      trk_quiet[t] = cyc + 1;
      trk_mem_detach_valid <= 1;
      trk_mem_detach_trk   <= t[5:0];
      @(posedge clk);
      trk_mem_detach_valid <= 0;
      sink_hold = 0;
      repeat (80) @(posedge clk);
      rresp_forced = 0;
      if (late_logged != late0 + 2 * round)
        fail($sformatf(
             "round %0d: %0d late records, expected %0d", round, late_logged - late0, 2 * round));
      if (ev_late != 2 * round)
        fail($sformatf("round %0d: %0d late events, expected %0d", round, ev_late, 2 * round));
      if (rbeat_open.size() != 0)
        fail($sformatf("round %0d: %0d beats neither delivered nor logged", round, rbeat_open.size()
             ));
    end
    if (n_reads < 500 || n_writes < 500) fail("too little traffic");
    $display(
        "buffer-sourced failed writes: %0d served beats, %0d restored beats, %0d beats met an LLC return",
        n_served_buffer, n_restore_buffer, n_clash);
    if (n_served_buffer == 0 || n_restore_buffer == 0 || n_clash == 0)
      fail("failed buffer-sourced writes not exercised");
    if (n_served == 0 || n_restore == 0 || n_taken == 0) fail("failed-write paths not exercised");
    if (resets_done != 1) fail("reset under traffic did not run");

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "tb_mem");
    end
  end

  initial begin
    #5000000;
    $display("TEST FAILED: timeout");
    $fatal(1, "tb_mem timeout");
  end

endmodule
