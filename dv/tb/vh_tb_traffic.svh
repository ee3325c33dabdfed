// Random traffic: shared instruction streams, private and shared data, I/O and atomics
class vh_tb_traffic;
  vh_tb_env env;
  bit enable;

  line_t code[$];
  line_t shared[$];
  line_t iob[$];
  vh_tb_line_q priv[VH_CORE_N];
  bit locked[line_t];

  int rate_pct[VH_RQ_N];
  int stream_base[VH_CORE_N];
  int stream_pos[VH_CORE_N];
  int burst_left[VH_CORE_N];
  int n_streams;

  // Core mix: code, private, shared, evict, atomic, clean-shared
  int w_core[6];
  // I/O mix: read, write, atomic
  int w_io[3];
  int pf_pct;
  int excl_load_pct;
  int excl_store_pct;
  // Share of I/O writes and atomics sent to lines that cores cache
  int cached_pct;
  int issued;

  function new(vh_tb_env env);
    this.env = env;
    for (int c = 0; c < VH_CORE_N; c++) priv[c] = new();
    w_core = '{40, 25, 20, 6, 6, 3};
    w_io = '{50, 30, 20};
    pf_pct = 30;
    excl_load_pct = 10;
    excl_store_pct = 15;
    cached_pct = 0;
    n_streams = 4;
    for (int n = 0; n < VH_RQ_N; n++) rate_pct[n] = 10;
  endfunction

  // Lines of one region spread over the first `sets` sets
  function line_t make_line(int region_tag, int k, int sets);
    bit [VH_SLA_W-1:0] sla;
    sla = (VH_SLA_W'(region_tag + k / sets) << env.set_w) | VH_SLA_W'(k % sets);
    return line_of(sla, env.slice);
  endfunction

  function void build(int sets, int code_n, int shared_n, int priv_n, int iob_n);
    code.delete();
    shared.delete();
    iob.delete();
    for (int k = 0; k < code_n; k++) code.push_back(make_line(32'h100, k, sets));
    for (int k = 0; k < shared_n; k++) shared.push_back(make_line(32'h4000, k, sets));
    for (int k = 0; k < iob_n; k++) iob.push_back(make_line(32'h8000, k, sets));
    for (int c = 0; c < VH_CORE_N; c++) begin
      priv[c].q.delete();
      for (int k = 0; k < priv_n; k++)
      priv[c].q.push_back(make_line(32'h10000 + c * 32'h1000, k, sets));
      stream_base[c] = (c % n_streams) * (code_n / n_streams);
      stream_pos[c]  = env.rng.range(0, code_n - 1);
      burst_left[c]  = 0;
    end
  endfunction

  function int pick(int w[]);
    int total = 0;
    int r;
    foreach (w[i]) total += w[i];
    r = env.rng.range(0, total - 1);
    foreach (w[i]) begin
      if (r < w[i]) return i;
      r -= w[i];
    end
    return 0;
  endfunction

  function void step();
    if (!enable) return;
    for (int n = 0; n < VH_RQ_N; n++) begin
      vh_tb_node nd = env.nodes[n];
      if (nd.outstanding() >= nd.max_out || nd.silent) continue;
      if (n < VH_CORE_N && burst_left[n] > 0) code_read(nd);
      else if (env.rng.chance(rate_pct[n])) begin
        if (n < VH_CORE_N) core_op(nd);
        else io_op(nd);
      end
    end
  endfunction

  // Replay of a shared instruction stream as a burst of reads and prefetches
  function void code_read(vh_tb_node nd);
    int c = nd.id;
    line_t line;
    if (burst_left[c] == 0) begin
      burst_left[c] = env.rng.range(2, 8);
      if (env.rng.chance(15)) stream_pos[c] = env.rng.range(0, code.size() - 1);
    end
    line = code[(stream_base[c]+stream_pos[c])%code.size()];
    stream_pos[c]++;
    burst_left[c]--;
    if (nd.busy(line) || nd.state(line) != VH_ST_I) return;
    if (env.rng.chance(pf_pct)) void'(nd.prefetch(line));
    else void'(nd.read_shared(line));
    issued++;
  endfunction

  function void data_op(vh_tb_node nd, line_t line);
    vh_tb_txn t;
    bit [2:0] st;
    if (nd.busy(line) || locked.exists(line)) return;
    st = nd.state(line);
    if (is_unique(st)) begin
      if (env.rng.chance(60)) nd.write_local(line);
      else if (env.rng.chance(25)) void'(nd.evict_line(line, env.rng.range(1, 2)));
    end else if (st != VH_ST_I) begin
      if (env.rng.chance(excl_store_pct)) begin
        t = nd.request(VH_REQ_EXCL_STORE, addr_of(line), VH_SIZE_LINE);
        t.write_after = 1;
      end else if (env.rng.chance(60)) begin
        t = nd.upgrade(line);
        t.write_after = 1;
      end else if (env.rng.chance(40)) void'(nd.evict_line(line, env.rng.range(1, 2)));
      else return;
    end else if (env.rng.chance(excl_load_pct)) begin
      void'(nd.request(VH_REQ_EXCL_LOAD, addr_of(line), VH_SIZE_LINE));
    end else if (env.rng.chance(50)) begin
      t = nd.read_shared(line);
      t.write_after = env.rng.chance(30);
    end else begin
      t = nd.read_unique(line);
      t.write_after = 1;
    end
    issued++;
  endfunction

  function void core_op(vh_tb_node nd);
    case (pick(
        w_core
    ))
      0: code_read(nd);
      1: data_op(nd, priv[nd.id].q[env.rng.range(0, priv[nd.id].q.size()-1)]);
      2: data_op(nd, shared[env.rng.range(0, shared.size()-1)]);
      3: begin
        line_t held[$];
        foreach (nd.lines[l]) if (!nd.busy(l)) held.push_back(l);
        if (held.size() > 0) begin
          void'(nd.evict_line(held[env.rng.range(0, held.size()-1)], env.rng.range(1, 2)));
          issued++;
        end
      end
      4: home_atomic(nd);
      default: begin
        line_t line = priv[nd.id].q[env.rng.range(0, priv[nd.id].q.size()-1)];
        if (!nd.busy(line)) begin
          void'(nd.clean_shared(line));
          issued++;
        end
      end
    endcase
  endfunction

  function line_t any_line();
    case (env.rng.range(
        0, 3
    ))
      0: return code[env.rng.range(0, code.size()-1)];
      1: return shared[env.rng.range(0, shared.size()-1)];
      2: return iob[env.rng.range(0, iob.size()-1)];
      default: begin
        int c = env.rng.range(0, VH_CORE_N - 1);
        return priv[c].q[env.rng.range(0, priv[c].q.size()-1)];
      end
    endcase
  endfunction

  function void io_op(vh_tb_node nd);
    case (pick(
        w_io
    ))
      0: begin
        bit [2:0] size = 3'(env.rng.range(0, 6));
        int off = env.rng.range(0, (64 >> size) - 1) << size;
        void'(nd.read_nosnp(addr_of(any_line()) | 48'(off), size));
        issued++;
      end
      1: home_write(nd);
      default: home_atomic(nd);
    endcase
  endfunction

  function bit take_iob(output line_t line);
    if (cached_pct > 0 && env.rng.chance(cached_pct)) return take_cached(line);
    line = iob[env.rng.range(0, iob.size()-1)];
    if (locked.exists(line)) return 0;
    locked[line] = 1;
    env.chk.home_begin(line);
    return 1;
  endfunction

  // A cached line is taken only while no core has a request or writeback of it in flight,
  // and cores then leave it unwritten until the home write closes. A store that lands
  // between the write and its proof would otherwise be judged against the wrong version.
  // Code lines are left out, because they stay read-only for the read-error tests.
  function bit take_cached(output line_t line);
    if (env.rng.chance(50)) line = shared[env.rng.range(0, shared.size()-1)];
    else begin
      int c = env.rng.range(0, VH_CORE_N - 1);
      line = priv[c].q[env.rng.range(0, priv[c].q.size()-1)];
    end
    if (locked.exists(line)) return 0;
    for (int c = 0; c < VH_CORE_N; c++) if (env.nodes[c].busy(line)) return 0;
    locked[line] = 1;
    env.chk.home_begin(line);
    return 1;
  endfunction

  function void home_write(vh_tb_node nd);
    line_t line;
    vh_tb_txn t;
    ldata_t d;
    ldata_t cur;
    lpsn_t p;
    lbe_t be = '0;
    bit [2:0] size;
    int off;
    if (!take_iob(line)) return;
    for (int i = 0; i < 16; i++) d[i*32+:32] = 32'(env.rng.next());
    if (env.rng.chance(50)) begin
      size = VH_SIZE_LINE;
      off  = 0;
      be   = '1;
    end else begin
      size = 3'(env.rng.range(0, 6));
      off  = env.rng.range(0, (64 >> size) - 1) << size;
      for (int i = 0; i < (1 << size); i++) be[off+i] = 1;
    end
    t = nd.write_nosnp(addr_of(line) | 48'(off), size, d, be);
    t.home_write = 1;
    cur = env.chk.current(line);
    p = env.chk.current_psn(line);
    for (int i = 0; i < 64; i++) if (be[i]) cur[i*8+:8] = d[i*8+:8];
    for (int c = 0; c < 8; c++) if (be[c*8+:8] == 8'hff) p[c] = 0;
    t.expect_data = cur;
    t.expect_psn  = p;
    issued++;
  endfunction

  function void home_atomic(vh_tb_node nd);
    line_t line;
    vh_tb_txn t;
    bit [2:0] size;
    int off;
    bit [4:0] opc;
    if (!take_iob(line)) return;
    size = env.rng.chance(50) ? 3'd3 : 3'd2;
    off = env.rng.range(0, (64 >> size) - 1) << size;
    opc = 5'(VH_REQ_ATOM_ADD + env.rng.range(0, 6));
    t = nd.atomic(
        opc,
        addr_of(
            line
        ) | 48'(off),
        size,
        env.rng.next(),
        env.rng.chance(
            50
        ) ? get_bytes(
            env.chk.current(line), off, 1 << size) : env.rng.next()
    );
    t.home_write = 1;
    issued++;
  endfunction

  function void on_done(vh_tb_txn t);
    vh_tb_node nd = env.nodes[t.node];
    if (t.write_after && is_unique(nd.state(t.line)) && !nd.busy(t.line)) nd.write_local(t.line);
    if (!t.home_write) return;
    if (t.opc == VH_REQ_WR_NOSNP_FULL || t.opc == VH_REQ_WR_NOSNP_PTL) begin
      vh_tb_txn rb = nd.read_nosnp(addr_of(t.line), VH_SIZE_LINE);
      rb.readback = 1;
      rb.home_write = 1;
      rb.expect_data = t.expect_data;
      rb.expect_psn = t.expect_psn;
      rb.t_accept = t.t_issue;
    end else if (t.readback) begin
      env.chk.home_end(t.line, t.expect_data, t.expect_psn, t.t_accept);
      locked.delete(t.line);
    end else if (is_atomic(t.opc)) begin
      env.check_atomic(t);
      locked.delete(t.line);
    end
  endfunction
endclass
