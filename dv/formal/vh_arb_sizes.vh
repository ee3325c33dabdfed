// Eight trackers and two requesters for the grant-order proof, read ahead of the RTL as one unit
`include "vh_widths.vh"
`undef VH_RQ_N
`undef VH_RQ_W
`undef VH_TRK_N
`undef VH_TRK_W
`undef VH_QOS_SHARE_W
`undef VH_GRANT_RECLAIM_W
`define VH_RQ_N 2
`define VH_RQ_W 1
`define VH_TRK_N 8
`define VH_TRK_W 3
`define VH_QOS_SHARE_W 4
`define VH_GRANT_RECLAIM_W 4
