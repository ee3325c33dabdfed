// LLC-hit bandwidth and I/O write throughput with requests spread over the QoS classes

// Retry and grant bookkeeping seen at the RSP port
int retry_queue[4][$];
int retries_seen[4];
int grants_seen[4];
int retry_depth[4];
string book_error;

function void book_flag(string msg);
  if (book_error == "") book_error = msg;
endfunction

// While no more than 128 retried requests of a class wait, the grants of the class must follow
// its RetryAcks in order. Every test that uses this keeps 128 requests or fewer outstanding, so
// a deeper queue can only come from RetryAcks the slice should not have sent, and fails too.
function void book_rsp(rsp_t r);
  int q = int'(r.qos);
  if (!(r.opc inside {VH_RSP_RETRY_ACK, VH_RSP_PCRD_GRANT, VH_RSP_DECLINED})) return;
  if (r.htid != 0 || r.resp != 0 || r.err != 0 || r.fwd || r.dhome || r.pdirty || r.wbpend)
    book_flag($sformatf(
              "RSP opcode %0d to node %0d has htid %h resp %0d err %0d flags %b%b%b%b, expected 0",
              r.opc,
              r.tgt,
              r.htid,
              r.resp,
              r.err,
              r.fwd,
              r.dhome,
              r.pdirty,
              r.wbpend
              ));

  if (r.opc == VH_RSP_RETRY_ACK) begin
    retries_seen[q]++;
    retry_queue[q].push_back(int'(r.tgt));
    if (retry_queue[q].size() > retry_depth[q]) retry_depth[q] = retry_queue[q].size();
    if (retry_queue[q].size() > 128)
      book_flag($sformatf(
                "class %0d has %0d retried requests waiting, more than 128 outstanding",
                q,
                retry_queue[q].size()
                ));
  end

  if (r.opc == VH_RSP_PCRD_GRANT) begin
    grants_seen[q]++;
    if (r.txnid != 0)
      book_flag($sformatf("PCrdGrant to node %0d carries txnid %0d", r.tgt, r.txnid));
    if (retry_queue[q].size() == 0)
      book_flag($sformatf("PCrdGrant class %0d to node %0d with no retry waiting", q, r.tgt));
    else begin
      if (retry_queue[q][0] != int'(r.tgt))
        book_flag($sformatf(
                  "PCrdGrant class %0d went to node %0d, but node %0d was retried first (%0d waiting)",
                  q,
                  r.tgt,
                  retry_queue[q][0],
                  retry_queue[q].size()
                  ));
      void'(retry_queue[q].pop_front());
    end
  end
endfunction

task watch_grants();
  book_error = "";
  for (int q = 0; q < 4; q++) begin
    retry_queue[q].delete();
    retries_seen[q] = 0;
    grants_seen[q]  = 0;
    retry_depth[q]  = 0;
  end
  fork
    forever begin
      @(negedge env.vif.clk);
      if (env.vif.rst_n && env.vif.rsp_out_valid) book_rsp(rsp_unpack(env.vif.rsp_out_flit));
    end
  join_none
endtask

// Call once every request has finished
function void book_report(string name);
  string counts = "";
  for (int q = 3; q >= 0; q--) begin
    counts = {
      counts, $sformatf(" class%0d %0d/%0d/%0d", q, retries_seen[q], grants_seen[q], retry_depth[q])
    };
    if (retry_queue[q].size() > 0)
      book_flag($sformatf(
                "class %0d still owes %0d grants at the end, first to node %0d",
                q,
                retry_queue[q].size(),
                retry_queue[q][0]
                ));
  end
  $display("NOTE %s retries/grants/deepest queue:%s", name, counts);
  if (book_error != "") $display("NOTE %s grant bookkeeping: %s", name, book_error);
endfunction

function void book_check();
  expect_that(book_error == "", book_error);
endfunction

// QOS_AGING from +qos_aging, for comparing the grant order against the reset value
task set_aging();
  int aging;
  if ($value$plusargs("qos_aging=%d", aging)) env.apb_write(VH_REG_QOS_AGING, 32'(aging));
endtask

// Lines the load draws from
line_t test_lines[$];

// One line per set goes into the LLC through a dirty writeback
task fill_llc_pool(int tag);
  int finished = 0;
  test_lines.delete();
  for (int k = 0; k < (1 << env.set_w); k++) test_lines.push_back(env.line_at(k, tag));

  // The run loop is a child of this process too, so we count the workers
  for (int c = 0; c < VH_CORE_N; c++) begin
    fork
      automatic int core = c;
      begin
        for (int k = core; k < test_lines.size(); k += VH_CORE_N) begin
          vh_tb_txn t = nd[core].read_unique(test_lines[k]);
          env.wait_done(t);
          nd[core].write_local(test_lines[k]);
          t = nd[core].evict_line(test_lines[k], WB_DIRTY);
          env.wait_done(t);
        end
        finished++;
      end
    join_none
  end
  while (finished < VH_CORE_N) @(posedge env.vif.clk);
  settle();
endtask

function line_t pool_line();
  return test_lines[env.rng.range(0, test_lines.size()-1)];
endfunction

function int lines_in_cores();
  int total = 0;
  for (int n = 0; n < VH_CORE_N; n++) total += nd[n].lines_received;
  return total;
endfunction

function void drop_settled_lines(vh_tb_node node);
  line_t held[$];
  foreach (node.lines[line]) if (!node.busy(line)) held.push_back(line);
  foreach (held[i]) node.silent_drop(held[i]);
endfunction

// Worst latency and count per class, from the first REQ flit
function string class_latency(vh_tb_txn ts[$]);
  longint worst[4] = '{default: 0};
  int count[4] = '{default: 0};
  int retried[4] = '{default: 0};
  string text = "";
  foreach (ts[i]) begin
    int q = int'(ts[i].qos);
    if (!ts[i].done || ts[i].t_wire < 0) continue;
    count[q]++;
    if (ts[i].retries > 0) retried[q]++;
    if (ts[i].t_done - ts[i].t_wire > worst[q]) worst[q] = ts[i].t_done - ts[i].t_wire;
  end
  for (int q = 3; q >= 0; q--) begin
    text = {text, $sformatf(" class%0d %0d/%0d/%0d", q, worst[q], count[q], retried[q])};
  end
  return text;
endfunction

// 32 cores keep three ReadShared each in flight to random lines of the LLC pool, each in a
// random class, and drop every line as soon as it is read
task t_bw_llc_hit_classes(bit scrub);
  string tag = scrub ? "_scrub" : "";
  string name = {"bw_llc_hit_classes", tag};
  int window = 20000;
  int depth = 3;
  int lines0;
  int reads0;
  longint t_start;
  real rate;
  vh_tb_txn reads[$];

  void'($value$plusargs("outstanding=%d", depth));
  start();
  watch_grants();
  set_aging();
  if (scrub) env.apb_write(VH_REG_SCRUB_CTRL, 32'h0000_0001);
  fill_llc_pool(40);
  env.note("warm-up done");

  // Measurement
  reads0  = env.mem.rd_total;
  lines0  = lines_in_cores();
  t_start = env.now;
  while (env.now < t_start + window) begin
    for (int n = 0; n < VH_CORE_N; n++) begin
      drop_settled_lines(nd[n]);
      while (nd[n].outstanding() < depth) begin
        line_t line = pool_line();
        while (nd[n].busy(line) || nd[n].state(line) != VH_ST_I) line = pool_line();
        nd[n].qos = 2'(env.rng.range(0, 3));
        reads.push_back(nd[n].read_shared(line));
      end
    end
    @(posedge env.vif.clk);
  end
  rate = real'(lines_in_cores() - lines0) / real'(env.now - t_start);
  expect_that(env.mem.rd_total == reads0, $sformatf(
              "%0d memory reads during the LLC-hit window", env.mem.rd_total - reads0));

  settle();
  $display("FIGURE llc_hit_throughput_classes%s %0.3f lines/cycle target >= 0.45", tag, rate);
  $display("NOTE %s worst cycles/reads/retried:%s", name, class_latency(reads));
  book_report(name);
  expect_that(rate >= 0.45, $sformatf("LLC-hit throughput %0.3f lines per cycle under 0.45", rate));
  book_check();
  env.finish();
endtask

// Every I/O agent keeps 16 WriteNoSnp in flight to random lines that no cache holds, half of
// them full lines and half 1 to 32 bytes, each in a random class. No target is set, so the
// figure is a measurement. A line takes one write at a time, so the data checker can follow
// it. The lines stay out of the LLC because the reference monitor closes an I/O write that
// hits there only when a later request to the line completes, and thousands of open writes
// would slow it down far beyond the CI budget.
task t_io_write_mix_classes();
  int window = 20000;
  int depth = 16;
  int written = 0;
  bit busy_line[line_t];
  bit written_line[line_t];
  vh_tb_txn open[$];
  vh_tb_txn writes[$];
  vh_tb_txn checks[$];
  longint t_start;
  real rate;

  void'($value$plusargs("outstanding=%d", depth));
  start();
  watch_grants();
  set_aging();
  test_lines.delete();
  for (int k = 0; k < 4 << env.set_w; k++)
    test_lines.push_back(env.line_at(k % (1 << env.set_w), 50 + (k >> env.set_w)));

  // Measurement
  t_start = env.now;
  while (env.now < t_start + window || open.size() > 0) begin
    for (int i = open.size() - 1; i >= 0; i--)
    if (open[i].done) begin
      env.chk.home_end(open[i].line, open[i].expect_data, open[i].expect_psn, open[i].t_issue);
      busy_line.delete(open[i].line);
      written_line[open[i].line] = 1;
      if (open[i].t_done <= t_start + window) written++;
      open.delete(i);
    end
    if (env.now < t_start + window)
      for (int a = 0; a < VH_IO_N; a++) begin
        int n = VH_IO_BASE + a;
        while (nd[n].outstanding() < depth) begin
          line_t line = pool_line();
          vh_tb_txn t;
          while (busy_line.exists(line)) line = pool_line();
          busy_line[line] = 1;
          nd[n].qos = 2'(env.rng.range(0, 3));
          t = io_write_line(n, line);
          open.push_back(t);
          writes.push_back(t);
        end
      end
    @(posedge env.vif.clk);
  end
  rate = real'(written) / real'(window);

  // Read every written line back
  foreach (test_lines[k]) begin
    int n = VH_IO_BASE + k % VH_IO_N;
    vh_tb_txn t;
    if (!written_line.exists(test_lines[k])) continue;
    while (nd[n].outstanding() >= depth) @(posedge env.vif.clk);
    nd[n].qos = 2'(env.rng.range(0, 3));
    t = nd[n].read_nosnp(addr_of(test_lines[k]), VH_SIZE_LINE);
    t.readback = 1;
    t.expect_data = env.chk.current(test_lines[k]);
    t.expect_psn = env.chk.current_psn(test_lines[k]);
    checks.push_back(t);
  end
  env.wait_all(checks);

  settle();
  $display("FIGURE io_write_throughput_classes %0.3f writes/cycle (%0d in %0d cycles)", rate,
           written, window);
  $display("NOTE io_write_mix_classes worst cycles/writes/retried:%s", class_latency(writes));
  book_report("io_write_mix_classes");
  book_check();
  env.finish();
endtask

function vh_tb_txn io_write_line(int n, line_t line);
  vh_tb_txn t;
  ldata_t d;
  ldata_t now_d = env.chk.current(line);
  lpsn_t now_p = env.chk.current_psn(line);
  lbe_t be = '0;
  bit [2:0] size = VH_SIZE_LINE;
  int off = 0;

  for (int i = 0; i < 16; i++) d[i*32+:32] = 32'(env.rng.next());
  if (env.rng.chance(50)) be = '1;
  else begin
    size = 3'(env.rng.range(0, 5));
    off  = env.rng.range(0, (64 >> size) - 1) << size;
    for (int i = 0; i < (1 << size); i++) be[off+i] = 1;
  end
  env.chk.home_begin(line);
  t = nd[n].write_nosnp(addr_of(line) | 48'(off), size, d, be);
  for (int i = 0; i < 64; i++) if (be[i]) now_d[i*8+:8] = d[i*8+:8];
  for (int c = 0; c < 8; c++) if (be[c*8+:8] == 8'hff) now_p[c] = 0;
  t.expect_data = now_d;
  t.expect_psn  = now_p;
  return t;
endfunction
