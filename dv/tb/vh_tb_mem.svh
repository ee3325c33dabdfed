// AXI4 memory slave with random latency, reordering across IDs and error injection
class vh_tb_mem;
  vh_tb_env env;

  ldata_t data[line_t];
  lpsn_t psn[line_t];
  bit rerr[line_t];
  bit berr[line_t];
  bit [1:0] rerr_code;
  bit [1:0] berr_code;
  int berr_seen;
  // Error responses by line, and whether a line leaves berr after its first error
  int berr_count[line_t];
  bit berr_once;
  int berr_budget;
  line_t berr_pending;
  int berr_slot;

  // One B or one two-beat R burst for an ID that names nothing outstanding, sent while the slice
  // has its ready up
  int stray_b_id;
  int stray_r_id;
  bit [1:0] stray_rresp;
  bit stray_b_on;
  bit stray_r_on;
  int stray_r_beat;
  int strays_taken;

  // Fail when RREADY or BREADY is high with nothing outstanding
  bit check_ready;

  // Hold AWREADY and WREADY low while set
  bit aw_hold;
  bit w_hold;

  int rd_lat_min;
  int rd_lat_max;
  int wr_lat_min;
  int wr_lat_max;
  int ready_pct;
  int gap_pct;

  typedef struct {
    int id;
    line_t line;
    ldata_t d;
    lpsn_t p;
    bit err;
    longint due;
  } rd_t;

  typedef struct {
    int id;
    line_t line;
  } aw_t;

  typedef struct {
    bit [255:0] d;
    bit [31:0] s;
    bit [3:0] u;
    bit last;
  } w_t;

  typedef struct {
    int id;
    line_t line;
    ldata_t d;
    bit [63:0] s;
    lpsn_t p;
    bit err;
    longint due;
  } wr_t;

  rd_t rdq[$];
  aw_t awq[$];
  w_t wq[$];
  wr_t bq[$];
  bit rd_busy[64];
  bit wr_busy[64];
  int rd_out;
  int wr_out;
  int rd_out_peak;
  int wr_out_peak;

  bit r_active;
  rd_t r_cur;
  int r_beat;
  bit b_active;
  wr_t b_cur;

  int rd_count[line_t];
  int last_rid[line_t];
  int wr_count[line_t];
  int rd_total;
  int wr_total;
  line_t aw_lines[$];

  // Previous-cycle request channel state for the stability rule
  bit ar_wait;
  bit [VH_AXI_ID_W-1:0] ar_id_q;
  bit [47:0] ar_addr_q;
  bit aw_wait;
  bit [VH_AXI_ID_W-1:0] aw_id_q;
  bit [47:0] aw_addr_q;
  bit w_wait;
  bit [255:0] w_data_q;

  function new(vh_tb_env env);
    this.env = env;
    rd_lat_min = 8;
    rd_lat_max = 40;
    wr_lat_min = 8;
    wr_lat_max = 40;
    ready_pct = 100;
    gap_pct = 0;
    rerr_code = 2'b10;
    berr_code = 2'b10;
    berr_budget = -1;
    stray_b_id = -1;
    stray_r_id = -1;
    reset();
  endfunction

  // Pending transfers die with the memory path; contents survive
  function void reset();
    rdq.delete();
    awq.delete();
    wq.delete();
    bq.delete();
    for (int i = 0; i < 64; i++) begin
      rd_busy[i] = 0;
      wr_busy[i] = 0;
    end
    rd_out   = 0;
    wr_out   = 0;
    r_active = 0;
    b_active = 0;
    ar_wait  = 0;
    aw_wait  = 0;
    w_wait   = 0;
  endfunction

  function void peek(line_t line, output ldata_t d, output lpsn_t p);
    if (data.exists(line)) begin
      d = data[line];
      p = psn[line];
    end else begin
      d = mem_pattern(line);
      p = '0;
    end
  endfunction

  function bit idle();
    return rd_out == 0 && wr_out == 0 && awq.size() == 0 && wq.size() == 0;
  endfunction

  function void act();
    int ready_idx[$];

    env.vif.axi_arready = env.rng.chance(ready_pct);
    env.vif.axi_awready = !aw_hold && env.rng.chance(ready_pct);
    env.vif.axi_wready  = !w_hold && env.rng.chance(ready_pct);

    // Read data, one burst at a time, bursts in any order across IDs
    if (!r_active && !(gap_pct > 0 && env.rng.chance(gap_pct))) begin
      foreach (rdq[i]) if (rdq[i].due <= env.now) ready_idx.push_back(i);
      if (ready_idx.size() > 0) begin
        int k = ready_idx[env.rng.range(0, ready_idx.size()-1)];
        r_cur = rdq[k];
        rdq.delete(k);
        r_active = 1;
        r_beat   = 0;
      end
    end
    if (!r_active && !stray_r_on && stray_r_id >= 0 && env.vif.axi_rready) begin
      stray_r_on   = 1;
      stray_r_beat = 0;
    end
    if (stray_r_on) begin
      env.vif.axi_rvalid = 1;
      env.vif.axi_rid = VH_AXI_ID_W'(stray_r_id);
      env.vif.axi_rdata = {8{32'(32'h5700_0000 + stray_r_beat)}};
      env.vif.axi_ruser = '0;
      env.vif.axi_rresp = stray_rresp;
      env.vif.axi_rlast = stray_r_beat == 1;
    end else begin
      env.vif.axi_rvalid = r_active;
      env.vif.axi_rid = r_active ? VH_AXI_ID_W'(r_cur.id) : '0;
      env.vif.axi_rdata = r_active ? r_cur.d[r_beat*256+:256] : '0;
      env.vif.axi_ruser = r_active ? r_cur.p[r_beat*4+:4] : '0;
      env.vif.axi_rresp = (r_active && r_cur.err) ? rerr_code : 2'b00;
      env.vif.axi_rlast = r_active && (r_beat == 1);
    end

    // Write responses in any order
    ready_idx.delete();
    if (!b_active && !(gap_pct > 0 && env.rng.chance(gap_pct))) begin
      foreach (bq[i]) if (bq[i].due <= env.now) ready_idx.push_back(i);
      if (ready_idx.size() > 0) begin
        int k = ready_idx[env.rng.range(0, ready_idx.size()-1)];
        b_cur = bq[k];
        bq.delete(k);
        b_active = 1;
      end
    end
    if (!b_active && stray_b_id >= 0 && env.vif.axi_bready) stray_b_on = 1;
    env.vif.axi_bvalid = b_active || stray_b_on;
    env.vif.axi_bid = stray_b_on ? VH_AXI_ID_W'(stray_b_id) : b_active ? VH_AXI_ID_W'(b_cur.id) : '0;
    env.vif.axi_bresp = (!stray_b_on && b_active && b_cur.err) ? berr_code : 2'b00;
  endfunction

  function void drive_idle();
    env.vif.axi_arready = 0;
    env.vif.axi_awready = 0;
    env.vif.axi_wready = 0;
    env.vif.axi_rvalid = 0;
    env.vif.axi_rid = '0;
    env.vif.axi_rdata = '0;
    env.vif.axi_ruser = '0;
    env.vif.axi_rresp = '0;
    env.vif.axi_rlast = 0;
    env.vif.axi_bvalid = 0;
    env.vif.axi_bid = '0;
    env.vif.axi_bresp = '0;
  endfunction

  function void check_shape(string ch, bit [7:0] len, bit [2:0] size, bit [1:0] burst,
                            bit [47:0] addr);
    if (len != 1 || size != 5 || burst != 2'b01 || addr[5:0] != 0)
      env.fail(
          $sformatf(
          "AXI %s len %0d size %0d burst %0d addr %h is not one line", ch, len, size, burst, addr));
  endfunction

  function void observe();
    bit arv = env.vif.axi_arvalid;
    bit awv = env.vif.axi_awvalid;
    bit wv = env.vif.axi_wvalid;

    // Valid must stay up with its payload until taken
    if (ar_wait && (!arv || env.vif.axi_arid != ar_id_q || env.vif.axi_araddr != ar_addr_q))
      env.fail("AXI AR changed or dropped before ARREADY");
    if (aw_wait && (!awv || env.vif.axi_awid != aw_id_q || env.vif.axi_awaddr != aw_addr_q))
      env.fail("AXI AW changed or dropped before AWREADY");
    if (w_wait && (!wv || env.vif.axi_wdata != w_data_q))
      env.fail("AXI W changed or dropped before WREADY");
    ar_wait = arv && !env.vif.axi_arready;
    ar_id_q = env.vif.axi_arid;
    ar_addr_q = env.vif.axi_araddr;
    aw_wait = awv && !env.vif.axi_awready;
    aw_id_q = env.vif.axi_awid;
    aw_addr_q = env.vif.axi_awaddr;
    w_wait = wv && !env.vif.axi_wready;
    w_data_q = env.vif.axi_wdata;

    // Read address
    if (arv && env.vif.axi_arready) begin
      rd_t r;
      int  id = int'(env.vif.axi_arid);
      check_shape("AR", env.vif.axi_arlen, env.vif.axi_arsize, env.vif.axi_arburst,
                  env.vif.axi_araddr);
      if (id >= VH_AXI_RD_N) env.fail($sformatf("AXI read ID %0d out of range", id));
      if (rd_busy[id]) env.fail($sformatf("AXI read ID %0d reused while outstanding", id));
      r.id   = id;
      r.line = env.vif.axi_araddr[47:6];
      peek(r.line, r.d, r.p);
      r.err = rerr.exists(r.line);
      r.due = env.now + env.rng.range(rd_lat_min, rd_lat_max);
      rdq.push_back(r);
      if (env.trace) $display("[%0d] axi AR id %0d line %h", env.now, id, r.line);
      rd_busy[id] = 1;
      rd_out++;
      if (rd_out > rd_out_peak) rd_out_peak = rd_out;
      if (rd_out > VH_AXI_RD_N) env.fail($sformatf("%0d AXI reads outstanding", rd_out));
      rd_total++;
      last_rid[r.line] = id;
      if (rd_count.exists(r.line)) rd_count[r.line]++;
      else rd_count[r.line] = 1;
    end

    // Write address and data
    if (awv && env.vif.axi_awready) begin
      aw_t a;
      a.id   = int'(env.vif.axi_awid);
      a.line = env.vif.axi_awaddr[47:6];
      check_shape("AW", env.vif.axi_awlen, env.vif.axi_awsize, env.vif.axi_awburst,
                  env.vif.axi_awaddr);
      if (a.id >= VH_AXI_WR_N) env.fail($sformatf("AXI write ID %0d out of range", a.id));
      if (wr_busy[a.id]) env.fail($sformatf("AXI write ID %0d reused while outstanding", a.id));
      wr_busy[a.id] = 1;
      wr_out++;
      if (wr_out > wr_out_peak) wr_out_peak = wr_out;
      if (wr_out > VH_AXI_WR_N) env.fail($sformatf("%0d AXI writes outstanding", wr_out));
      awq.push_back(a);
      aw_lines.push_back(a.line);
      if (env.trace) $display("[%0d] axi AW id %0d line %h", env.now, a.id, a.line);
    end
    if (wv && env.vif.axi_wready) begin
      w_t w;
      w.d = env.vif.axi_wdata;
      w.s = env.vif.axi_wstrb;
      w.u = env.vif.axi_wuser;
      w.last = env.vif.axi_wlast;
      wq.push_back(w);
    end
    while (awq.size() > 0 && wq.size() >= 2) begin
      wr_t b;
      aw_t a = awq.pop_front();
      w_t  w0 = wq.pop_front();
      w_t  w1 = wq.pop_front();
      if (w0.last || !w1.last) env.fail("AXI WLAST not on the second beat");
      if (w0.s != '1 || w1.s != '1) env.fail("AXI WSTRB not all ones");
      b.id = a.id;
      b.line = a.line;
      b.d = {w1.d, w0.d};
      b.s = {w1.s, w0.s};
      b.p = {w1.u, w0.u};
      b.err = berr.exists(a.line) && berr_budget != 0;
      if (b.err && berr_budget > 0) berr_budget--;
      if (b.err) begin
        berr_pending = a.line;
        berr_slot = a.id;
        if (berr_once) berr.delete(a.line);
      end
      b.due = env.now + env.rng.range(wr_lat_min, wr_lat_max);
      bq.push_back(b);
    end

    if (check_ready && env.vif.axi_rready && rd_out == 0 && !arv)
      env.fail("RREADY high with no read outstanding");
    if (check_ready && env.vif.axi_bready && wr_out == 0 && !awv)
      env.fail("BREADY high with no write outstanding");

    // Read data handshake, a beat for an unknown ID first
    if (stray_r_on && env.vif.axi_rready) begin
      strays_taken++;
      if (stray_r_beat == 1) begin
        stray_r_on = 0;
        stray_r_id = -1;
      end else stray_r_beat = 1;
    end else if (r_active && env.vif.axi_rready) begin
      if (env.trace)
        $display(
            "[%0d] axi R id %0d beat %0d resp %0d", env.now, r_cur.id, r_beat, env.vif.axi_rresp
        );
      if (r_beat == 1) begin
        r_active = 0;
        rd_busy[r_cur.id] = 0;
        rd_out--;
      end else r_beat = 1;
    end

    // The write becomes visible at its response
    if (stray_b_on && env.vif.axi_bready) begin
      strays_taken++;
      stray_b_on = 0;
      stray_b_id = -1;
    end else if (b_active && env.vif.axi_bready) begin
      if (env.trace)
        $display(
            "[%0d] axi B id %0d line %h resp %0d", env.now, b_cur.id, b_cur.line, env.vif.axi_bresp
        );
      b_active = 0;
      wr_busy[b_cur.id] = 0;
      wr_out--;
      wr_total++;
      if (wr_count.exists(b_cur.line)) wr_count[b_cur.line]++;
      else wr_count[b_cur.line] = 1;
      if (b_cur.err) begin
        berr_seen++;
        berr_count[b_cur.line] = berr_count.exists(b_cur.line) ? berr_count[b_cur.line] + 1 : 1;
      end else begin
        ldata_t d;
        lpsn_t  p;
        peek(b_cur.line, d, p);
        for (int i = 0; i < 64; i++) if (b_cur.s[i]) d[i*8+:8] = b_cur.d[i*8+:8];
        data[b_cur.line] = d;
        psn[b_cur.line]  = b_cur.p;
      end
    end
  endfunction
endclass
