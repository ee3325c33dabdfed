// Pinned SF and LLC ways of every tracker, and the mask of them for the set in P1.
// A way is pinned from the tracker's first pass that writes it until the tracker frees, so
// that neither replacement policy can pick a way whose data is still owed to a requester.
`include "vh_widths.vh"

module vh_trk_pin #(
    parameter SET_W = 10
) (
    input wire clk,
    input wire rst_n,

    input wire                 alloc_valid,
    input wire [`VH_TRK_W-1:0] alloc_idx,
    input wire                 free_valid,
    input wire [`VH_TRK_W-1:0] free_idx,

    // decision for the request op in P3
    input wire                    update_valid,
    input wire [   `VH_TRK_W-1:0] update_idx,
    input wire [`VH_PIN_OP_W-1:0] update_pin_sf,
    input wire [`VH_PIN_OP_W-1:0] update_pin_llt,
    input wire [   `VH_WAY_W-1:0] sf_p3_way,
    input wire [   `VH_WAY_W-1:0] llt_p3_way,

    input wire [`VH_TRK_N-1:0] ent_live,
    input wire [`VH_TRK_N*`VH_SLA_W-1:0] ent_sla_flat,

    input  wire                 p1_valid,
    input  wire [    SET_W-1:0] p1_set,
    output reg  [`VH_WAY_N-1:0] dir_p2_pin_sf,
    output reg  [`VH_WAY_N-1:0] dir_p2_pin_llt
);

  localparam N = 64;
  localparam [1:0] PIN_SET = 2'd1;
  localparam [1:0] PIN_CLEAR = 2'd2;

  reg     [N-1:0] pin_sf_valid;
  reg     [  3:0] pin_sf_way    [0:N-1];
  reg     [N-1:0] pin_llt_valid;
  reg     [  3:0] pin_llt_way   [0:N-1];

  integer         e;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pin_sf_valid  <= {N{1'b0}};
      pin_llt_valid <= {N{1'b0}};
      for (e = 0; e < N; e = e + 1) begin
        pin_sf_way[e]  <= 4'd0;
        pin_llt_way[e] <= 4'd0;
      end
    end else begin
      for (e = 0; e < N; e = e + 1) begin
        if (alloc_valid && (alloc_idx == e[5:0])) begin
          pin_sf_valid[e]  <= 1'b0;
          pin_llt_valid[e] <= 1'b0;
        end else begin
          if (update_valid && (update_idx == e[5:0])) begin
            if (update_pin_sf == PIN_SET) begin
              pin_sf_valid[e] <= 1'b1;
              pin_sf_way[e]   <= sf_p3_way;
            end else if (update_pin_sf == PIN_CLEAR) begin
              pin_sf_valid[e] <= 1'b0;
            end
            if (update_pin_llt == PIN_SET) begin
              pin_llt_valid[e] <= 1'b1;
              pin_llt_way[e]   <= llt_p3_way;
            end else if (update_pin_llt == PIN_CLEAR) begin
              pin_llt_valid[e] <= 1'b0;
            end
          end
          if (free_valid && (free_idx == e[5:0])) begin
            pin_sf_valid[e]  <= 1'b0;
            pin_llt_valid[e] <= 1'b0;
          end
        end
      end
    end
  end

  // Pinned ways of live trackers in the set now in P1
  reg [15:0] pin_sf_p1;
  reg [15:0] pin_llt_p1;
  integer i;
  always @* begin
    pin_sf_p1  = 16'd0;
    pin_llt_p1 = 16'd0;
    for (i = 0; i < N; i = i + 1) begin
      if (ent_live[i] && (ent_sla_flat[i*37+:SET_W] == p1_set)) begin
        if (pin_sf_valid[i]) pin_sf_p1 = pin_sf_p1 | (16'd1 << pin_sf_way[i]);
        if (pin_llt_valid[i]) pin_llt_p1 = pin_llt_p1 | (16'd1 << pin_llt_way[i]);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dir_p2_pin_sf  <= 16'd0;
      dir_p2_pin_llt <= 16'd0;
    end else begin
      dir_p2_pin_sf  <= p1_valid ? pin_sf_p1 : 16'd0;
      dir_p2_pin_llt <= p1_valid ? pin_llt_p1 : 16'd0;
    end
  end

endmodule
