// Line buffer write ports under a mix of LLC returns, inbound beats and memory fills

// Every core keeps an AtomicAdd in flight on each of its four LLC-resident lines, so the LLC
// returns lines into the buffers and the ALU writes results. At the same time the eight I/O
// agents keep partial writes in flight, half to LLC-resident lines and half to lines that
// only memory holds, so WrData beats come in and memory fills wait for the shared write slot.
// A line takes its next write only once the last one has been read back (the generator's
// lock). The line buffer checker holds the shared slot to its bound, and afterwards every I/O
// line is read back through the memory-value checker.
task t_dbuf_shared_mix();
  int window = 3000;
  int finished = 0;
  int writes = 0;
  int atomics = 0;
  longint t_end;
  start();

  // Atomic lines and the LLC-resident I/O lines go into the LLC through dirty writebacks
  for (int c = 0; c < VH_CORE_N; c++) begin
    fork
      automatic int core = c;
      begin
        for (int k = 0; k < 6; k++) begin
          line_t l = (k < 4) ? env.line_at(
              core * 4 + k, 45
          ) : env.line_at(
              200 + core * 2 + k - 4, 46
          );
          vh_tb_txn t = nd[core].read_unique(l);
          env.wait_done(t);
          nd[core].write_local(l);
          t = nd[core].evict_line(l, WB_DIRTY);
          env.wait_done(t);
        end
        finished++;
      end
    join_none
  end
  while (finished < VH_CORE_N) @(posedge env.vif.clk);
  settle();

  t_end = env.now + window;
  while (env.now < t_end) begin
    for (int c = 0; c < VH_CORE_N; c++) begin
      for (int k = 0; k < 4; k++) begin
        line_t l = env.line_at(c * 4 + k, 45);
        if (!nd[c].busy(l) && !env.gen.locked.exists(l)) begin
          vh_tb_txn t;
          env.gen.locked[l] = 1;
          env.chk.home_begin(l);
          t = nd[c].atomic(
              VH_REQ_ATOM_ADD,
              addr_of(
                  l
              ) | 48'(8 * env.rng.range(
                  0, 7
              )),
              3'd3,
              64'(env.rng.range(
                  1, 1000
              )),
              0
          );
          t.home_write = 1;
          atomics++;
        end
      end
    end
    for (int a = 0; a < 8; a++) begin
      int pick = env.rng.range(0, 15);
      line_t l = (pick < 8) ? env.line_at(
          200 + a * 8 + pick, 46
      ) : env.line_at(
          300 + a * 8 + pick - 8, 47
      );
      if (!env.gen.locked.exists(l) && env.rng.chance(50)) begin
        bit [2:0] size = 3'(env.rng.range(0, 5));
        int off = env.rng.range(0, (64 >> size) - 1) << size;
        env.gen.locked[l] = 1;
        void'(start_home_write(32 + a, l, off, size));
        writes++;
      end
    end
    @(posedge env.vif.clk);
  end
  $display("dbuf_shared_mix: %0d atomics and %0d partial writes started in %0d cycles", atomics,
           writes, window);
  settle();

  // Every I/O line read back
  for (int a = 0; a < 8; a++) begin
    for (int i = 0; i < 16; i++) begin
      line_t l = (i < 8) ? env.line_at(200 + a * 8 + i, 46) : env.line_at(300 + a * 8 + i - 8, 47);
      read_expect(a, l, -1, -1, "read of an I/O line after the mix");
    end
  end
  env.finish();
endtask
