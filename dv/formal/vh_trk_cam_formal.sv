// Tracker CAM and wait chains against a tracker model. Only the first ACTIVE_N trackers
// are used and lines differ only in their low LINE_BITS bits, so requests collide often.
module vh_trk_cam_formal #(
    parameter ACTIVE_N  = 6,
    parameter LINE_BITS = 1
) (
    input wire        clk,
    input wire        rst_n,
    input wire        alloc_valid,
    input wire [ 5:0] alloc_idx,
    input wire [36:0] alloc_sla,
    input wire        leave_valid,
    input wire [ 5:0] leave_idx,
    input wire        free_valid,
    input wire [ 5:0] free_idx,
    input wire [ 5:0] watch_a,
    input wire [ 5:0] watch_b
);

  localparam N = 64;
  localparam SLA_W = 37;

  // Tracker model: allocated, then released by its leave, then freed
  reg  [        N-1:0] ent_valid;
  reg  [        N-1:0] ent_released;
  reg  [LINE_BITS-1:0] ent_line                              [0:N-1];
  wire [  N*SLA_W-1:0] ent_sla_flat;
  wire [        N-1:0] ent_owned = ent_valid & ~ent_released;

  wire                 alloc_match;
  wire [        N-1:0] cam_wait;
  wire                 wake_valid;
  wire [          5:0] wake_idx;
  wire                 alloc_wait;
  wire [        N-1:0] cam_has_succ;
  wire [          5:0] cam_handoff_succ;

  vh_trk_cam u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cam_sla_flat(ent_sla_flat),
      .cam_live(ent_owned),
      .alloc_valid(alloc_valid),
      .alloc_idx(alloc_idx),
      .alloc_sla(alloc_sla),
      .alloc_atomic(1'b0),
      .leave_valid(leave_valid),
      .leave_idx(leave_idx),
      .alloc_match(alloc_match),
      .alloc_wait(alloc_wait),
      .cam_wait(cam_wait),
      .cam_has_succ(cam_has_succ),
      .cam_succ_atomic(),
      .cam_handoff_succ(cam_handoff_succ),
      .cam_handoff_idx(6'd0),
      .wake_valid(wake_valid),
      .wake_idx(wake_idx)
  );

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @* if (!started) assume (!rst_n);

  always @* begin
    assume (!alloc_valid || (alloc_idx < ACTIVE_N && !ent_valid[alloc_idx]));
    assume (alloc_sla[SLA_W-1:LINE_BITS] == {(SLA_W - LINE_BITS) {1'b0}});
    assume (!leave_valid || (ent_owned[leave_idx] && !cam_wait[leave_idx]));
    assume (!free_valid || (ent_valid[free_idx] && ent_released[free_idx]));
  end

  integer k;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_valid <= {N{1'b0}};
      ent_released <= {N{1'b0}};
    end else begin
      if (free_valid) ent_valid[free_idx] <= 1'b0;
      if (leave_valid) ent_released[leave_idx] <= 1'b1;
      if (alloc_valid) begin
        ent_valid[alloc_idx] <= 1'b1;
        ent_released[alloc_idx] <= 1'b0;
      end
    end
  end

  // Line registers as a mux per entry, which the solver handles far better than a shift
  always @(posedge clk) begin
    for (k = 0; k < N; k = k + 1)
    if (alloc_valid && alloc_idx == k) ent_line[k] <= alloc_sla[LINE_BITS-1:0];
  end

  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_sla
      assign ent_sla_flat[g*SLA_W+:SLA_W] = {{(SLA_W - LINE_BITS) {1'b0}}, ent_line[g]};
    end
  endgenerate

  // Two watched entries, fixed from the first cycle
  reg [5:0] watch_a_seen;
  reg [5:0] watch_b_seen;
  always @(posedge clk) begin
    watch_a_seen <= watch_a;
    watch_b_seen <= watch_b;
  end

  always @* begin
    assume (watch_a != watch_b && watch_a < ACTIVE_N && watch_b < ACTIVE_N);
    if (started) assume (watch_a == watch_a_seen && watch_b == watch_b_seen);
  end

  wire [LINE_BITS-1:0] line_a = ent_line[watch_a];
  wire [LINE_BITS-1:0] line_b = ent_line[watch_b];
  wire [LINE_BITS-1:0] alloc_line = alloc_sla[LINE_BITS-1:0];
  wire same_line = ent_owned[watch_a] && ent_owned[watch_b] && line_a == line_b;

  // Entry a was accepted before entry b on the same line
  reg a_first;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) a_first <= 1'b0;
    else if (alloc_valid && alloc_idx == watch_a) a_first <= 1'b0;
    else if (alloc_valid && alloc_idx == watch_b)
      a_first <= ent_owned[watch_a] && line_a == alloc_line &&
          !(leave_valid && leave_idx == watch_a);
  end

  // Owner of the watched entry's line
  // A match counts the tracker leaving now, the wait does not
  reg a_has_owner;
  reg line_in_cam;
  reg line_in_cam_staying;
  always @* begin
    a_has_owner = 1'b0;
    line_in_cam = 1'b0;
    line_in_cam_staying = 1'b0;
    for (k = 0; k < N; k = k + 1) begin
      if (ent_owned[k] && !cam_wait[k] && ent_line[k] == line_a) a_has_owner = 1'b1;
      if (ent_owned[k] && ent_line[k] == alloc_line) line_in_cam = 1'b1;
      if (ent_owned[k] && ent_line[k] == alloc_line && !(leave_valid && leave_idx == k))
        line_in_cam_staying = 1'b1;
    end
  end

  // Acceptance order among the trackers of one line, as the bound checker keeps it
  reg [ACTIVE_N-1:0] older[0:ACTIVE_N-1];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < ACTIVE_N; k = k + 1) older[k] <= {ACTIVE_N{1'b0}};
    end else if (alloc_valid && alloc_idx < ACTIVE_N) begin
      for (k = 0; k < ACTIVE_N; k = k + 1)
      older[k][alloc_idx] <= ent_owned[k] && ent_line[k] == alloc_line &&
          !(leave_valid && leave_idx == k);
      older[alloc_idx] <= {ACTIVE_N{1'b0}};
    end
  end

  // Chain shape: links join waiting trackers of one line from older to younger, every
  // waiting tracker has one link in, each line one owner and one tail, the owner is the
  // oldest, and a link skips no tracker of its line
  reg unused_clear;
  reg links_ok;
  reg preds_ok;
  reg tails_ok;
  reg order_ok;
  reg owner_oldest;
  reg links_next;
  integer m;
  integer n;
  integer q;
  integer preds;
  wire [N-1:0] cam_succ_any = u_dut.cam_has_succ;

  always @* begin
    unused_clear = (ent_valid[N-1:ACTIVE_N] == 0) && (cam_wait[N-1:ACTIVE_N] == 0) &&
        (cam_succ_any[N-1:ACTIVE_N] == 0);
    links_ok = 1'b1;
    preds_ok = 1'b1;
    tails_ok = 1'b1;
    order_ok = 1'b1;
    owner_oldest = 1'b1;
    links_next = 1'b1;
    for (m = 0; m < ACTIVE_N; m = m + 1) begin
      if (cam_succ_any[m]) begin
        if (!(ent_owned[m] && u_dut.succ[m] < ACTIVE_N && ent_owned[u_dut.succ[m]] &&
            cam_wait[u_dut.succ[m]] && ent_line[u_dut.succ[m]] == ent_line[m] &&
            older[m][u_dut.succ[m]]))
          links_ok = 1'b0;
      end
      if (older[m][m]) order_ok = 1'b0;
      preds = 0;
      for (n = 0; n < ACTIVE_N; n = n + 1)
      if (cam_succ_any[n] && u_dut.succ[n] == m) preds = preds + 1;
      if (preds != ((ent_owned[m] && cam_wait[m]) ? 1 : 0)) preds_ok = 1'b0;
      for (n = 0; n < ACTIVE_N; n = n + 1) begin
        if (n != m && ent_owned[m] && ent_owned[n] && ent_line[m] == ent_line[n]) begin
          if (!cam_succ_any[m] && !cam_succ_any[n]) tails_ok = 1'b0;
          if (older[m][n] == older[n][m]) order_ok = 1'b0;
          for (q = 0; q < ACTIVE_N; q = q + 1)
          if (ent_owned[q] && ent_line[q] == ent_line[m] && older[m][n] && older[n][q] && !older[m][q])
            order_ok = 1'b0;
          if (!cam_wait[m] && !older[m][n]) owner_oldest = 1'b0;
        end
      end
    end
    for (m = 0; m < ACTIVE_N; m = m + 1) begin
      for (n = 0; n < ACTIVE_N; n = n + 1) begin
        if (cam_succ_any[m] && n != m && n != u_dut.succ[m] && ent_owned[n] &&
            ent_line[n] == ent_line[m] && older[n][u_dut.succ[m]] && !older[n][m])
          links_next = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      a_cam_unused_clear : assert (unused_clear);
      a_cam_links : assert (links_ok);
      a_cam_one_pred : assert (preds_ok);
      a_cam_line_tail : assert (tails_ok);
      a_cam_order : assert (order_ok);
      a_cam_owner_oldest : assert (owner_oldest);
      a_cam_link_next : assert (links_next);
      a_cam_first_older : assert (a_first == older[watch_a][watch_b]);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      a_cam_one_owner : assert (!(same_line && !cam_wait[watch_a] && !cam_wait[watch_b]));
      a_cam_waiter_owned : assert (!(ent_owned[watch_a] && cam_wait[watch_a]) || a_has_owner);
      a_cam_match : assert (alloc_match == (alloc_valid && line_in_cam));
      a_cam_wait_new : assert (alloc_wait == (alloc_valid && line_in_cam_staying));
      a_cam_wake_waiter : assert (!wake_valid || (ent_owned[wake_idx] && cam_wait[wake_idx]));
      a_cam_wake_order :
      assert (!(wake_valid && wake_idx == watch_b && same_line && cam_wait[watch_a] && a_first));
      a_cam_idle_clear : assert (ent_owned[watch_a] || !cam_wait[watch_a]);
    end
  end

endmodule
