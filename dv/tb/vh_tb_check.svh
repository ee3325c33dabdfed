// Global memory-value checker and single-writer checker
class vh_tb_version;
  ldata_t d;
  lpsn_t  p;
  longint from;
  longint ends;
endclass

class vh_tb_history;
  vh_tb_version v[$];
  bit open;
  longint open_since;
endclass

class vh_tb_check;
  vh_tb_env env;

  vh_tb_history hist[line_t];

  typedef struct {
    line_t line;
    ldata_t d;
    lpsn_t p;
    longint t0;
    longint t1;
    int node;
    string what;
  } read_t;

  read_t deferred[$];
  int holders[line_t];
  int uniq[line_t];
  int owners[line_t];
  int dirty_cores[line_t];

  // Poisoned LLC fill beside a silent owner: written, then kept while the owner holds the line,
  // then carried once to the next dirty holder until the LLC copy is dropped
  typedef enum {
    BESIDE_FILL,
    BESIDE_OWNER,
    BESIDE_HANDED,
    BESIDE_NEXT
  } beside_t;
  beside_t poison_beside[line_t];

  // Count a dirty LLC copy as a holder too, read through the backdoor every cycle
  bit llc_holder;
  int reads_checked;
  int writes_seen;

  function new(vh_tb_env env);
    this.env = env;
  endfunction

  function vh_tb_history get(line_t line);
    if (!hist.exists(line)) begin
      vh_tb_history h = new();
      vh_tb_version v = new();
      env.mem.peek(line, v.d, v.p);
      // A read error poisons every chunk of the line
      if (env.mem.rerr.exists(line)) v.p = '1;
      v.from = 0;
      v.ends = FOREVER;
      h.v.push_back(v);
      hist[line] = h;
    end
    return hist[line];
  endfunction

  function ldata_t current(line_t line);
    vh_tb_history h = get(line);
    return h.v[h.v.size()-1].d;
  endfunction

  function lpsn_t current_psn(line_t line);
    vh_tb_history h = get(line);
    return h.v[h.v.size()-1].p;
  endfunction

  // A write by a core holding the line unique takes effect at once
  function void core_write(line_t line, ldata_t d, lpsn_t p);
    vh_tb_history h = get(line);
    vh_tb_version v = new();
    end_open(h);
    v.d = d;
    v.p = p;
    v.from = env.now;
    v.ends = FOREVER;
    h.v.push_back(v);
    writes_seen++;
  endfunction

  // A back-invalidation that an owner leaves unanswered puts the line into the LLC dirty with
  // every chunk poisoned, unless a late answer brings the data, and the owner keeps its copy.
  // The poisoned line is kept beside the current version, so that both are accepted until the
  // next write.
  function void home_poison(line_t line);
    vh_tb_history h = get(line);
    vh_tb_version v = new();
    v.d = '0;
    v.p = '1;
    v.from = env.now;
    v.ends = FOREVER;
    h.v.insert(h.v.size() - 1, v);
    poison_beside[line] = BESIDE_FILL;
  endfunction

  function void end_open(vh_tb_history h);
    foreach (h.v[i]) if (h.v[i].ends == FOREVER) h.v[i].ends = env.now;
  endfunction

  // Writes done by the slice (I/O writes, atomics) are known to have happened
  // only when a later completion proves it, so the new value may show from the
  // issue time and the old one until the proof.
  function void home_begin(line_t line);
    vh_tb_history h = get(line);
    if (h.open) env.fail($sformatf("testbench issued overlapping home writes to %h", line));
    h.open = 1;
    h.open_since = env.now;
  endfunction

  function void home_end(line_t line, ldata_t d, lpsn_t p, longint t_issue);
    vh_tb_history h = get(line);
    vh_tb_version v = new();
    end_open(h);
    v.d = d;
    v.p = p;
    v.from = t_issue;
    v.ends = FOREVER;
    h.v.push_back(v);
    h.open = 0;
    writes_seen++;
  endfunction

  function void home_abort(line_t line);
    vh_tb_history h = get(line);
    h.open = 0;
  endfunction

  function bit same(vh_tb_version v, ldata_t d, lpsn_t p);
    if (v.p != p) return 0;
    for (int c = 0; c < 8; c++) if (!p[c] && v.d[c*64+:64] != d[c*64+:64]) return 0;
    return 1;
  endfunction

  function bit match(read_t r);
    vh_tb_history h = get(r.line);
    for (int i = h.v.size() - 1; i >= 0; i--) begin
      if (h.v[i].ends < r.t0) break;
      if (h.v[i].from <= r.t1 && same(h.v[i], r.d, r.p)) return 1;
    end
    return 0;
  endfunction

  function void read(line_t line, ldata_t d, lpsn_t p, longint t0, int node, string what);
    read_t r;
    r.line = line;
    r.d = d;
    r.p = p;
    r.t0 = t0;
    r.t1 = env.now;
    r.node = node;
    r.what = what;
    if (match(r)) reads_checked++;
    else if (get(line).open) deferred.push_back(r);
    else report(r);
  endfunction

  function void report(read_t r);
    vh_tb_history h = get(r.line);
    vh_tb_version v = h.v[h.v.size()-1];
    for (int c = 0; c < 8; c++)
    if (v.d[c*64+:64] != r.d[c*64+:64] || v.p[c] != r.p[c]) begin
      env.fail($sformatf(
               "stale data: node %0d %s line %h chunk %0d read %h psn %b, latest %h psn %b",
               r.node,
               r.what,
               r.line,
               c,
               r.d[c*64+:64],
               r.p,
               v.d[c*64+:64],
               v.p
               ));
      return;
    end
    env.fail(
        $sformatf(
        "stale data: node %0d %s line %h matches no version in its window", r.node, r.what, r.line
        ));
  endfunction

  // A reset cuts open home writes short, so reads of their lines cannot be judged
  function void check_deferred(bit at_reset = 0);
    foreach (deferred[i]) begin
      if (match(deferred[i])) reads_checked++;
      else if (!(at_reset && get(deferred[i].line).open)) report(deferred[i]);
    end
    deferred.delete();
  endfunction

  // One writer or many readers per line over the cache models
  function void set_state(int node, line_t line, bit [2:0] old_st, bit [2:0] new_st);
    if (old_st == new_st) return;
    if (!holders.exists(line)) begin
      holders[line] = 0;
      uniq[line] = 0;
      owners[line] = 0;
    end
    if (old_st != VH_ST_I) begin
      holders[line]--;
      if (is_unique(old_st)) uniq[line]--;
      if (old_st == VH_ST_SD) owners[line]--;
    end
    if (new_st != VH_ST_I) begin
      holders[line]++;
      if (is_unique(new_st)) uniq[line]++;
      if (new_st == VH_ST_SD) owners[line]++;
    end
    if (uniq[line] > 1 || (uniq[line] == 1 && holders[line] > 1) || owners[line] > 1)
      env.fail($sformatf(
               "single writer broken on line %h: node %0d went %s, %0d holders, %0d unique, %0d owners",
               line,
               node,
               st_name(
                   new_st
               ),
               holders[line],
               uniq[line],
               owners[line]
               ));
    if (is_dirty(old_st) && dirty_cores.exists(line) && --dirty_cores[line] == 0) begin
      dirty_cores.delete(line);
      if (poison_beside.exists(line)) begin
        if (poison_beside[line] inside {BESIDE_FILL, BESIDE_OWNER})
          poison_beside[line] = BESIDE_HANDED;
        else poison_beside.delete(line);
      end
    end
    if (is_dirty(new_st)) begin
      bit first = !dirty_cores.exists(line);
      if (first && poison_beside.exists(line) && poison_beside[line] == BESIDE_HANDED)
        poison_beside[line] = BESIDE_NEXT;
      dirty_cores[line] = first ? 1 : dirty_cores[line] + 1;
    end
    if (llc_holder) check_llc_dirty();
    if (holders[line] == 0) begin
      holders.delete(line);
      uniq.delete(line);
      owners.delete(line);
    end
  endfunction

  // A silent owner put back beside its poisoned fill is allowed, and so is the owner that
  // takes the line from it by forwarding, because the ReadUnique drops the LLC copy only after
  // the forwarded data has reached the new owner. The fill writes its chunks over a few cycles,
  // so every chunk must be poisoned only from the first cycle in which all of them are.
  function void check_llc_dirty();
    line_t handed[$];
    foreach (poison_beside[line]) begin
      bit dirty = env.arrays.llc_dirty(line);
      bit poisoned = env.arrays.llc_poison(line) == '1;
      if (poison_beside[line] == BESIDE_FILL && dirty && poisoned)
        poison_beside[line] = BESIDE_OWNER;
      if (poison_beside[line] inside {BESIDE_HANDED, BESIDE_NEXT} && !dirty) handed.push_back(line);
    end
    foreach (handed[i]) poison_beside.delete(handed[i]);

    foreach (dirty_cores[line]) begin
      bit allowed = poison_beside.exists(
          line
      ) && (poison_beside[line] == BESIDE_FILL || env.arrays.llc_poison(
          line
      ) == '1);
      if (env.arrays.llc_dirty(line) && !allowed)
        env.fail($sformatf(
                 "single writer broken on line %h: dirty in the LLC with poison %b and in %0d cores",
                 line,
                 env.arrays.llc_poison(
                     line
                 ),
                 dirty_cores[line]
                 ));
    end
  endfunction

  function void reset();
    check_deferred(1);
    dirty_cores.delete();
    poison_beside.delete();
    hist.delete();
    holders.delete();
    uniq.delete();
    owners.delete();
  endfunction
endclass
