// Entry and generation for the next victim and for the reinstall of a holding entry's own
// victim. We track, per entry and generation, the cores that still owe a SnpResp to an ended
// use, and offer a slot whose owed cores the victim does not hold.
`include "vh_widths.vh"

module vh_sf_bi_slot (
    input wire clk,
    input wire rst_n,

    // Entry generations and free entries
    input wire [`VH_BI_N*`VH_GEN_W-1:0] ent_gen_flat,
    input wire [          `VH_BI_N-1:0] free_vec,

    // Snoop engine
    input wire                  snp_sf_done_valid,
    input wire [  `VH_BI_W-1:0] snp_sf_done_bi,
    input wire [`VH_CORE_N-1:0] snp_sf_done_owed,
    input wire                  snp_sf_late_valid,
    input wire [  `VH_BI_W-1:0] snp_sf_late_bi,
    input wire [ `VH_GEN_W-1:0] snp_sf_late_gen,
    input wire [`VH_CORE_W-1:0] snp_sf_late_core,

    // Fence, and data owed to ended uses by one core each
    input  wire [               `VH_RQ_N-1:0] fence_nodes,
    input  wire [           `VH_BI_USE_N-1:0] dbuf_sf_owed_use,
    input  wire [`VH_BI_USE_N*`VH_CORE_W-1:0] dbuf_sf_owed_core,
    output wire [             `VH_CORE_N-1:0] sf_fence_owed,

    // Offer to the next victim
    input  wire                  bi_ins_valid,
    input  wire [  `VH_BI_W-1:0] bi_ins_idx,
    input  wire                  bi_look_miss,
    output wire                  bi_look_free_any,
    output wire [  `VH_BI_W-1:0] bi_look_free_idx,
    output wire [ `VH_GEN_W-1:0] bi_look_free_gen,
    output wire                  bi_look_free_clean,
    output wire [`VH_CORE_N-1:0] bi_look_free_owed,
    output reg                   bi_look_free_moved,

    // Own slot of a holding entry
    input  wire [  `VH_BI_N-1:0] own_match,
    input  wire                  bi_look_own_miss,
    input  wire [  `VH_BI_W-1:0] bi_look_reinstall_idx,
    output reg                   own_valid,
    output reg  [  `VH_BI_W-1:0] own_idx,
    output reg  [ `VH_GEN_W-1:0] own_gen,
    output wire [`VH_CORE_N-1:0] bi_look_own_owed
);

  // The shared include files define names for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  function [2:0] first_of8;
    input [7:0] vec;
    integer n;
    begin
      first_of8 = 3'd0;
      for (n = 7; n >= 0; n = n - 1) if (vec[n]) first_of8 = n[2:0];
    end
  endfunction

  localparam GEN_N = 1 << VH_GEN_W;
  localparam USE_N = VH_BI_N * GEN_N;
  localparam USE_W = VH_BI_W + VH_GEN_W;

  wire [VH_GEN_W-1:0] ent_gen[0:VH_BI_N-1];

  genvar gi;
  generate
    for (gi = 0; gi < VH_BI_N; gi = gi + 1) begin : g_gen
      assign ent_gen[gi] = ent_gen_flat[gi*VH_GEN_W+:VH_GEN_W];
    end
  endgenerate

  // Cores that owe a SnpResp to an ended use, by entry and generation. A timed-out job adds the
  // cores it sent a snoop and never heard, and each late answer removes its core. Nothing else
  // clears a bit, because a late answer can come at any time.
  reg  [VH_CORE_N-1:0] use_owed     [0:USE_N-1];
  wire [VH_CORE_N-1:0] use_owed_all [0:USE_N-1];
  wire [    USE_N-1:0] use_owed_any;
  reg  [VH_CORE_N-1:0] owed_cores;

  genvar gu;
  generate
    for (gu = 0; gu < USE_N; gu = gu + 1) begin : g_use
      localparam [31:0] USE_ENT = gu / GEN_N;
      localparam [31:0] USE_GEN = gu % GEN_N;

      wire ended = snp_sf_done_valid && snp_sf_done_bi == USE_ENT[VH_BI_W-1:0] &&
          ent_gen[USE_ENT] == USE_GEN[VH_GEN_W-1:0];
      wire late = snp_sf_late_valid && snp_sf_late_bi == USE_ENT[VH_BI_W-1:0] &&
          snp_sf_late_gen == USE_GEN[VH_GEN_W-1:0];
      wire [VH_CORE_N-1:0] late_bit = late ? ({{(VH_CORE_N - 1) {1'b0}}, 1'b1} << snp_sf_late_core) :
          {VH_CORE_N{1'b0}};
      wire [VH_CORE_N-1:0] added = ended ? snp_sf_done_owed : {VH_CORE_N{1'b0}};

      // A core that owes the use its SnpData owes the generation as well
      wire [VH_CORE_N-1:0] data_bit = dbuf_sf_owed_use[gu] ?
          ({{(VH_CORE_N - 1) {1'b0}}, 1'b1} << dbuf_sf_owed_core[gu*VH_CORE_W+:VH_CORE_W]) :
          {VH_CORE_N{1'b0}};

      assign use_owed_all[gu] = use_owed[gu] | data_bit;
      assign use_owed_any[gu] = |use_owed_all[gu];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) use_owed[gu] <= {VH_CORE_N{1'b0}};
        else use_owed[gu] <= (use_owed[gu] | added) & ~late_bit & ~fence_nodes[VH_CORE_N-1:0];
      end
    end
  endgenerate

  // Cores owing a SnpResp to any ended use, for their fence clocks
  integer w;
  always @* begin
    owed_cores = {VH_CORE_N{1'b0}};
    for (w = 0; w < USE_N; w = w + 1) owed_cores = owed_cores | use_owed[w];
  end

  assign sf_fence_owed = owed_cores;

  // I/O agents are never snooped
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_fence_io = |fence_nodes[VH_RQ_N-1:VH_CORE_N];
  /* verilator lint_on UNUSEDSIGNAL */

  // Generations with no owed core, per entry. A free entry prefers its next generation, and a
  // holding entry that gives its slot to its own victim the one after its current use.
  wire [ VH_BI_N-1:0] ent_clean_any;
  wire [VH_GEN_W-1:0] ent_clean_gen [0:VH_BI_N-1];
  wire [VH_GEN_W-1:0] ent_own_gen   [0:VH_BI_N-1];

  function [VH_GEN_W-1:0] first_clean;
    input [GEN_N-1:0] clean;
    input [VH_GEN_W-1:0] start;
    integer n;
    reg [VH_GEN_W-1:0] gen;
    begin
      first_clean = start;
      for (n = GEN_N - 1; n >= 0; n = n - 1) begin
        gen = start + n[VH_GEN_W-1:0];
        if (clean[gen]) first_clean = gen;
      end
    end
  endfunction

  generate
    for (gu = 0; gu < VH_BI_N; gu = gu + 1) begin : g_clean
      wire [GEN_N-1:0] clean = ~use_owed_any[gu*GEN_N+:GEN_N];

      assign ent_clean_any[gu] = |clean;
      assign ent_clean_gen[gu] = first_clean(clean, ent_gen[gu]);
      assign ent_own_gen[gu]   = first_clean(clean, ent_gen[gu] + 2'd1);
    end
  endgenerate

  // Entry and generation offered to the next victim, registered so that P3 only compares the
  // victim's holders with one owed vector. A free entry with a generation that nobody owes fits
  // every victim, and the two lowest such entries are kept, so that the second can serve while
  // the first is being inserted in P4. When there is none, the offer steps through the pairs of
  // free entries, one pair per cycle while the pair's entry is not free and one per victim that
  // met its owed cores.
  wire [  VH_BI_N-1:0] clean_vec = free_vec & ent_clean_any;
  wire [          2:0] clean_first = first_of8(clean_vec);
  wire [  VH_BI_N-1:0] clean_rest = clean_vec & ~(8'd1 << clean_first);
  wire [          2:0] clean_second = first_of8(clean_rest);

  reg                  offer_valid;
  reg  [  VH_BI_W-1:0] offer_idx;
  reg  [ VH_GEN_W-1:0] offer_gen;
  reg                  offer_clean;
  reg  [VH_CORE_N-1:0] offer_owed;
  reg                  spare_valid;
  reg  [  VH_BI_W-1:0] spare_idx;
  reg  [ VH_GEN_W-1:0] spare_gen;
  reg  [    USE_W-1:0] scan_use;
  reg                  miss_last;

  wire [  VH_BI_W-1:0] scan_ent = scan_use[USE_W-1:VH_GEN_W];
  wire                 scan_step = !(|clean_vec) && (!free_vec[scan_ent] || miss_last);
  wire                 next_clean = |clean_vec;
  wire [  VH_BI_W-1:0] next_idx = next_clean ? clean_first : scan_ent;
  wire [ VH_GEN_W-1:0] next_gen = next_clean ? ent_clean_gen[clean_first] : scan_use[VH_GEN_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid <= 1'b0;
      offer_clean <= 1'b0;
      bi_look_free_moved <= 1'b0;
      spare_valid <= 1'b0;
      scan_use <= {USE_W{1'b0}};
      miss_last <= 1'b0;
    end else begin
      offer_valid <= next_clean || free_vec[scan_ent];
      offer_clean <= next_clean;
      // The ways were compared in P2 with the offer of the cycle before
      bi_look_free_moved <= {next_clean, next_idx, next_gen} != {offer_clean, offer_idx, offer_gen};
      spare_valid <= |clean_rest;
      if (scan_step) scan_use <= scan_use + 1'b1;
      miss_last <= bi_look_miss;
    end
  end

  always @(posedge clk) begin
    offer_idx  <= next_idx;
    offer_gen  <= next_gen;
    offer_owed <= next_clean ? {VH_CORE_N{1'b0}} : use_owed_all[scan_use];
    spare_idx  <= clean_second;
    spare_gen  <= ent_clean_gen[clean_second];
  end

  // The insert now in P4 may be taking the offered entry
  wire offer_taken = bi_ins_valid && bi_ins_idx == offer_idx;

  assign bi_look_free_any   = offer_taken ? spare_valid : offer_valid;
  assign bi_look_free_idx   = offer_taken ? spare_idx : offer_idx;
  assign bi_look_free_gen   = offer_taken ? spare_gen : offer_gen;
  assign bi_look_free_clean = offer_clean;
  assign bi_look_free_owed  = offer_owed;

  // Own slot of a holding entry. The entry that may carry the reinstall of the op now in P2 is
  // found a cycle early, and its offered generation goes to P2 with the owed cores, as for a free
  // entry. The generation is one with no owed core when the entry has one, else the entry's own
  // pointer, which steps each time a victim met the generation's owed cores.
  reg  [VH_GEN_W-1:0] own_ptr       [0:VH_BI_N-1];
  reg                 own_miss_last;
  reg  [ VH_BI_W-1:0] own_miss_idx;
  wire [VH_GEN_W-1:0] own_try_gen   [0:VH_BI_N-1];

  generate
    for (gi = 0; gi < VH_BI_N; gi = gi + 1) begin : g_own
      assign own_try_gen[gi] = ent_clean_any[gi] ? ent_own_gen[gi] : own_ptr[gi];
    end
  endgenerate

  wire [ VH_BI_W-1:0] own_next_idx = first_of8(own_match);
  wire [VH_GEN_W-1:0] own_next_gen = own_try_gen[own_next_idx];

  assign bi_look_own_owed = use_owed_all[{own_next_idx, own_next_gen}];

  integer o;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (o = 0; o < VH_BI_N; o = o + 1) own_ptr[o] <= {VH_GEN_W{1'b0}};
      own_valid <= 1'b0;
      own_miss_last <= 1'b0;
    end else begin
      own_valid <= |own_match;
      own_miss_last <= bi_look_own_miss;
      if (own_miss_last) own_ptr[own_miss_idx] <= own_ptr[own_miss_idx] + 1'b1;
    end
  end

  always @(posedge clk) begin
    own_idx <= own_next_idx;
    own_gen <= own_next_gen;
    own_miss_idx <= bi_look_reinstall_idx;
  end

endmodule
