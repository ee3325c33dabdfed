// SnpResp collection: decode of every SnpResp against the job table, the stray log for
// answers that match no awaited core of a live job and pay no open data run of a silent
// back-invalidation owner, and the per-core count of WriteBack-pending answers that a
// back-invalidation took, in its job or in its data run.
`include "vh_widths.vh"

module vh_snp_rsp (
    input wire clk,
    input wire rst_n,

    input wire                 ing_rsp_valid,
    input wire [`VH_RSP_W-1:0] ing_rsp_flit,

    // Job table lookup
    input  wire [`VH_CORE_N-1:0] rsp_wait,
    input  wire                  rsp_slot_match,
    output wire                  rsp_take,
    output wire                  rsp_late,
    output wire [   `VH_TRK_W:0] rsp_slot,
    output wire [ `VH_GEN_W-1:0] rsp_gen,
    output wire [`VH_CORE_N-1:0] rsp_bit,
    output wire [`VH_CORE_W-1:0] rsp_core,
    output wire                  rsp_keep,
    output wire                  rsp_owner,
    output wire                  rsp_owner_dirty,
    output wire                  rsp_fwd,
    output wire                  rsp_dhome,
    output wire                  rsp_pdirty,

    // WriteBack-pending release
    input  wire                  dir_p4_wbpend_dec_valid,
    input  wire [`VH_CORE_W-1:0] dir_p4_wbpend_dec_node,
    output wire [`VH_CORE_N-1:0] snp_wbpend_nz,

    // SnpResp naming a back-invalidation entry that no running job took
    output reg                  snp_sf_late_valid,
    output reg [  `VH_BI_W-1:0] snp_sf_late_bi,
    output reg [ `VH_GEN_W-1:0] snp_sf_late_gen,
    output reg [`VH_CORE_W-1:0] snp_sf_late_core,
    output reg                  snp_sf_late_dhome,
    output reg                  snp_sf_late_owed,

    // Back-invalidation entries whose silent owner may still answer in a data run
    input wire [           `VH_BI_N-1:0] sf_snp_owed_open,
    input wire [ `VH_BI_N*`VH_GEN_W-1:0] sf_snp_owed_gen,
    input wire [`VH_BI_N*`VH_CORE_W-1:0] sf_snp_owed_core,

    // RAS event port
    output reg                      snp_ev_valid,
    output reg  [     `VH_EV_W-1:0] snp_ev_class,
    output wire [     `VH_PA_W-1:0] snp_ev_addr,
    output reg  [   `VH_NODE_W-1:0] snp_ev_node,
    output reg  [`VH_EV_INFO_W-1:0] snp_ev_info,
    output reg  [     `VH_EV_N-1:0] snp_ev_cnt
);

  `include "vh_params.vh"
  `include "vh_flit.vh"

  localparam VEC_W = VH_CORE_N;
  localparam WBPEND_W = 4;
  localparam [WBPEND_W-1:0] WBPEND_MAX = {WBPEND_W{1'b1}};

  // Response decode
  wire [VH_RSP_OPC_W-1:0] rsp_opc = ing_rsp_flit[VH_RSP_OPC_LSB+:VH_RSP_OPC_W];
  wire [VH_NODE_W-1:0] rsp_src = ing_rsp_flit[VH_RSP_SRC_LSB+:VH_NODE_W];
  wire [VH_HTID_W-1:0] rsp_htid = ing_rsp_flit[VH_RSP_HTID_LSB+:VH_HTID_W];
  wire [2:0] rsp_state = ing_rsp_flit[VH_RSP_RESP_LSB+:3];
  assign rsp_fwd = ing_rsp_flit[VH_RSP_FWD_BIT];
  assign rsp_dhome = ing_rsp_flit[VH_RSP_DHOME_BIT];
  assign rsp_pdirty = ing_rsp_flit[VH_RSP_PDIRTY_BIT];
  wire rsp_wbpend = ing_rsp_flit[VH_RSP_WBPEND_BIT];

  wire rsp_snoop = ing_rsp_valid && rsp_opc == VH_RSP_SNP_RESP;
  wire rsp_is_bi = rsp_htid[VH_HTID_BI_BIT];
  assign rsp_gen = rsp_htid[VH_HTID_GEN_LSB+:VH_GEN_W];
  wire rsp_idx_ok = !rsp_is_bi || rsp_htid[VH_TRK_W-1:VH_BI_W] == 3'b000;
  assign rsp_slot = rsp_is_bi ? {1'b1, 3'b000, rsp_htid[VH_BI_W-1:0]} :
      {1'b0, rsp_htid[VH_TRK_W-1:0]};
  wire rsp_from_core = rsp_src[VH_NODE_W-1:VH_CORE_W] == 2'b00;
  assign rsp_core = rsp_src[VH_CORE_W-1:0];
  assign rsp_bit  = {{(VEC_W - 1) {1'b0}}, 1'b1} << rsp_core;

  wire rsp_job = rsp_idx_ok && rsp_slot_match;
  wire rsp_awaited = rsp_from_core && |(rsp_wait & rsp_bit);
  assign rsp_take = rsp_snoop && rsp_job && rsp_awaited;
  wire rsp_unmatched = rsp_snoop && !(rsp_job && rsp_awaited);
  assign rsp_late = rsp_unmatched && rsp_idx_ok && rsp_from_core;
  wire bi_late = rsp_late && rsp_is_bi;

  // Silent owner paying its debt in the data run
  wire [VH_BI_W-1:0] owed_idx = rsp_htid[VH_BI_W-1:0];
  wire owed_run = bi_late && sf_snp_owed_open[owed_idx] &&
      sf_snp_owed_gen[owed_idx*VH_GEN_W+:VH_GEN_W] == rsp_gen &&
      sf_snp_owed_core[owed_idx*VH_CORE_W+:VH_CORE_W] == rsp_core;
  wire rsp_stray = rsp_unmatched && !owed_run;

  // Late answers to back-invalidations, so that the entry knows which cores still owe one
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) snp_sf_late_valid <= 1'b0;
    else snp_sf_late_valid <= bi_late;
  end

  always @(posedge clk) begin
    if (bi_late) begin
      snp_sf_late_bi <= rsp_htid[VH_BI_W-1:0];
      snp_sf_late_gen <= rsp_gen;
      snp_sf_late_core <= rsp_core;
      snp_sf_late_dhome <= rsp_dhome;
      snp_sf_late_owed <= owed_run;
    end
  end

  assign rsp_keep = rsp_state != VH_ST_I || rsp_wbpend;
  assign rsp_owner = rsp_state == VH_ST_UC || rsp_state == VH_ST_UD || rsp_state == VH_ST_SD;
  assign rsp_owner_dirty = rsp_state == VH_ST_UD || rsp_state == VH_ST_SD;

  // Stray log
  assign snp_ev_addr = {VH_PA_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_ev_valid <= 1'b0;
      snp_ev_cnt   <= {VH_EV_N{1'b0}};
    end else begin
      snp_ev_valid <= rsp_stray;
      snp_ev_cnt   <= {{(VH_EV_N - 1) {1'b0}}, rsp_stray} << VH_EV_RSP_STRAY;
    end
  end

  always @(posedge clk) begin
    if (rsp_stray) begin
      snp_ev_class <= VH_EV_RSP_STRAY;
      snp_ev_node  <= rsp_src;
      snp_ev_info  <= {6'd0, rsp_job, rsp_htid};
    end
  end

  // Writeback-pending answers to back-invalidations, per core. An answer taken by its job or by
  // the data run of a silent owner counts, since the core then leaves the SF, and a stray does
  // not. The count lags the answer by a cycle, long before the entry can free its line.
  reg [VH_CORE_N*WBPEND_W-1:0] wbpend_count;
  reg wbpend_take;
  reg [VH_CORE_W-1:0] wbpend_core;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) wbpend_take <= 1'b0;
    else wbpend_take <= rsp_is_bi && rsp_wbpend && (rsp_take || owed_run);
  end

  always @(posedge clk) if (rsp_snoop) wbpend_core <= rsp_core;

  genvar c;
  generate
    for (c = 0; c < VH_CORE_N; c = c + 1) begin : g_wbpend
      wire [WBPEND_W-1:0] count_q = wbpend_count[c*WBPEND_W+:WBPEND_W];
      wire increment = wbpend_take && wbpend_core == c;
      wire decrement = dir_p4_wbpend_dec_valid && dir_p4_wbpend_dec_node == c;

      assign snp_wbpend_nz[c] = |count_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) wbpend_count[c*WBPEND_W+:WBPEND_W] <= {WBPEND_W{1'b0}};
        else if (increment && !decrement && count_q != WBPEND_MAX)
          wbpend_count[c*WBPEND_W+:WBPEND_W] <= count_q + 1'b1;
        else if (decrement && !increment && count_q != {WBPEND_W{1'b0}})
          wbpend_count[c*WBPEND_W+:WBPEND_W] <= count_q - 1'b1;
      end
    end
  endgenerate

endmodule
