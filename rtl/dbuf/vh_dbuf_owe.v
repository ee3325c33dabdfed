// Data owed after a timeout. When a close leaves beats of a WrData or SnpData arm missing, the
// arm's sender owes them from then on, and we keep the tracker from reuse, or mark the
// back-invalidation generation as owed by that core, until the beats come with the old htid.
// The arm leaves out of the record every beat that a timed-out tracker refused up to and
// including the close, so a beat pays here only from the cycle after the record.
// A late SnpResp with dhome clear from the owing snoopee ends its debt, and a fence ends every
// debt of the fenced node.
`include "vh_widths.vh"

module vh_dbuf_owe (
    input wire clk,
    input wire rst_n,

    // Closes
    input wire                  owe_wr_valid,
    input wire                  owe_snp_valid,
    input wire [ `VH_TRK_W-1:0] owe_trk,
    input wire [`VH_NODE_W-1:0] owe_wr_node,
    input wire [ `VH_GEN_W-1:0] owe_wr_gen,
    input wire [           1:0] owe_wr_miss,
    input wire [`VH_NODE_W-1:0] owe_snp_node,
    input wire [ `VH_GEN_W-1:0] owe_snp_gen,
    input wire [           1:0] owe_snp_miss,
    input wire                  owe_bi_valid,
    input wire [  `VH_BI_W-1:0] owe_bi,
    input wire [`VH_NODE_W-1:0] owe_bi_node,
    input wire [ `VH_GEN_W-1:0] owe_bi_gen,
    input wire [           1:0] owe_bi_miss,

    // Late beats and SnpResps; only the header fields are read
    input wire ing_dat_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`VH_DAT_W-1:0] ing_dat_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire ing_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`VH_RSP_W-1:0] ing_rsp_flit,
    /* verilator lint_on UNUSEDSIGNAL */

    // Fence
    input wire [  `VH_RQ_N-1:0] fence_nodes,
    input wire                  fence_new_valid,
    input wire [`VH_NODE_W-1:0] fence_new_node,

    output wire [              `VH_TRK_N-1:0] dbuf_trk_owed,
    output wire [           `VH_BI_USE_N-1:0] dbuf_sf_owed_use,
    output wire [`VH_BI_USE_N*`VH_CORE_W-1:0] dbuf_sf_owed_core,
    output reg  [               `VH_RQ_N-1:0] dbuf_fence_owed
);

  `include "vh_params.vh"
  `include "vh_flit.vh"

  localparam USE_N = VH_BI_N << VH_GEN_W;
  localparam USE_W = VH_BI_W + VH_GEN_W;
  localparam [VH_NODE_W-1:0] REQUESTER_LIMIT = VH_RQ_N[VH_NODE_W-1:0];
  localparam [VH_NODE_W-1:0] CORE_LIMIT = VH_CORE_N[VH_NODE_W-1:0];

  function node_fenced;
    input [VH_NODE_W-1:0] node;
    begin
      node_fenced = (node < REQUESTER_LIMIT) && fence_nodes[node[VH_RQ_W-1:0]];
    end
  endfunction

  // New debts. An arm open to any core, or to none, names no debtor.
  wire wr_new = owe_wr_valid && (owe_wr_node < REQUESTER_LIMIT) && !node_fenced(owe_wr_node);
  wire snp_new = owe_snp_valid && (owe_snp_node < CORE_LIMIT) && !node_fenced(owe_snp_node);
  wire bi_new = owe_bi_valid && (owe_bi_node < CORE_LIMIT) && !node_fenced(owe_bi_node);
  wire [USE_W-1:0] bi_new_use = {owe_bi, owe_bi_gen};

  // Late beats
  wire [VH_DAT_OPC_W-1:0] dat_opc = ing_dat_flit[VH_DAT_OPC_LSB+:VH_DAT_OPC_W];
  wire [VH_HTID_W-1:0] dat_htid = ing_dat_flit[VH_DAT_HTID_LSB+:VH_HTID_W];
  wire [VH_NODE_W-1:0] dat_src = ing_dat_flit[VH_DAT_SRC_LSB+:VH_NODE_W];
  wire [1:0] dat_beat_bit = ing_dat_flit[VH_DAT_BEAT_BIT] ? 2'b10 : 2'b01;
  wire dat_bi = dat_htid[VH_HTID_BI_BIT];
  wire [VH_GEN_W-1:0] dat_gen = dat_htid[VH_HTID_GEN_LSB+:VH_GEN_W];
  wire [VH_TRK_W-1:0] dat_trk = dat_htid[VH_TRK_W-1:0];
  wire [USE_W-1:0] dat_use = {dat_htid[VH_BI_W-1:0], dat_gen};
  wire dat_wr = ing_dat_valid && !dat_bi && (dat_opc == VH_DAT_WR_DATA);
  wire dat_snp = ing_dat_valid && (dat_opc == VH_DAT_SNP_DATA);

  // Late SnpResps that say no data went home
  wire [VH_RSP_OPC_W-1:0] rsp_opc = ing_rsp_flit[VH_RSP_OPC_LSB+:VH_RSP_OPC_W];
  wire [VH_HTID_W-1:0] rsp_htid = ing_rsp_flit[VH_RSP_HTID_LSB+:VH_HTID_W];
  wire [VH_NODE_W-1:0] rsp_src = ing_rsp_flit[VH_RSP_SRC_LSB+:VH_NODE_W];
  wire rsp_bi = rsp_htid[VH_HTID_BI_BIT];
  wire [VH_GEN_W-1:0] rsp_gen = rsp_htid[VH_HTID_GEN_LSB+:VH_GEN_W];
  wire [VH_TRK_W-1:0] rsp_trk = rsp_htid[VH_TRK_W-1:0];
  wire [USE_W-1:0] rsp_use = {rsp_htid[VH_BI_W-1:0], rsp_gen};
  wire rsp_none = ing_rsp_valid && (rsp_opc == VH_RSP_SNP_RESP) && !ing_rsp_flit[VH_RSP_DHOME_BIT];

  // Tracker debts
  reg [1:0] wr_miss[0:VH_TRK_N-1];
  reg [VH_NODE_W-1:0] wr_node[0:VH_TRK_N-1];
  reg [VH_GEN_W-1:0] wr_gen[0:VH_TRK_N-1];
  reg [1:0] snp_miss[0:VH_TRK_N-1];
  reg [VH_NODE_W-1:0] snp_node[0:VH_TRK_N-1];
  reg [VH_GEN_W-1:0] snp_gen[0:VH_TRK_N-1];

  genvar t;
  generate
    for (t = 0; t < VH_TRK_N; t = t + 1) begin : g_trk
      wire wr_set = wr_new && owe_trk == t;
      wire snp_set = snp_new && owe_trk == t;
      wire wr_paid = dat_wr && dat_trk == t && dat_gen == wr_gen[t] && dat_src == wr_node[t];
      wire snp_hit = !dat_bi && dat_trk == t && dat_gen == snp_gen[t] && dat_src == snp_node[t];
      wire snp_paid = dat_snp && snp_hit;
      wire snp_none = rsp_none && !rsp_bi && rsp_trk == t && rsp_gen == snp_gen[t] &&
          rsp_src == snp_node[t];
      wire wr_fence = fence_new_valid && wr_node[t] == fence_new_node;
      wire snp_fence = fence_new_valid && snp_node[t] == fence_new_node;

      assign dbuf_trk_owed[t] = (wr_miss[t] != 2'b00) || (snp_miss[t] != 2'b00);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wr_miss[t]  <= 2'b00;
          snp_miss[t] <= 2'b00;
        end else begin
          if (wr_set) wr_miss[t] <= owe_wr_miss;
          else if (wr_fence) wr_miss[t] <= 2'b00;
          else if (wr_paid) wr_miss[t] <= wr_miss[t] & ~dat_beat_bit;

          if (snp_set) snp_miss[t] <= owe_snp_miss;
          else if (snp_fence || snp_none) snp_miss[t] <= 2'b00;
          else if (snp_paid) snp_miss[t] <= snp_miss[t] & ~dat_beat_bit;
        end
      end

      always @(posedge clk) begin
        if (wr_set) begin
          wr_node[t] <= owe_wr_node;
          wr_gen[t]  <= owe_wr_gen;
        end
        if (snp_set) begin
          snp_node[t] <= owe_snp_node;
          snp_gen[t]  <= owe_snp_gen;
        end
      end
    end
  endgenerate

  // Back-invalidation debts, by entry and generation, since an entry goes on with other
  // generations while one is owed
  reg [1:0] bi_miss[0:USE_N-1];
  reg [VH_CORE_W-1:0] bi_core[0:USE_N-1];

  genvar u;
  generate
    for (u = 0; u < USE_N; u = u + 1) begin : g_use
      wire set = bi_new && bi_new_use == u;
      wire [VH_NODE_W-1:0] node = {{(VH_NODE_W - VH_CORE_W) {1'b0}}, bi_core[u]};
      wire paid = dat_snp && dat_bi && dat_use == u && dat_src == node;
      wire none = rsp_none && rsp_bi && rsp_use == u && rsp_src == node;
      wire fence = fence_new_valid && node == fence_new_node;

      assign dbuf_sf_owed_use[u] = (bi_miss[u] != 2'b00);
      assign dbuf_sf_owed_core[u*VH_CORE_W+:VH_CORE_W] = bi_core[u];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bi_miss[u] <= 2'b00;
          bi_core[u] <= {VH_CORE_W{1'b0}};
        end else if (set) begin
          bi_miss[u] <= owe_bi_miss;
          bi_core[u] <= owe_bi_node[VH_CORE_W-1:0];
        end else if (fence || none) begin
          bi_miss[u] <= 2'b00;
        end else if (paid) begin
          bi_miss[u] <= bi_miss[u] & ~dat_beat_bit;
        end
      end
    end
  endgenerate

  // Debtors by node, for their fence clocks
  reg [VH_RQ_N-1:0] owed_next;
  integer k;
  always @* begin
    owed_next = {VH_RQ_N{1'b0}};
    for (k = 0; k < VH_TRK_N; k = k + 1) begin
      if (wr_miss[k] != 2'b00) owed_next[wr_node[k][VH_RQ_W-1:0]] = 1'b1;
      if (snp_miss[k] != 2'b00) owed_next[snp_node[k][VH_RQ_W-1:0]] = 1'b1;
    end
    for (k = 0; k < USE_N; k = k + 1) if (bi_miss[k] != 2'b00) owed_next[{1'b0, bi_core[k]}] = 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dbuf_fence_owed <= {VH_RQ_N{1'b0}};
    else dbuf_fence_owed <= owed_next;
  end

endmodule
