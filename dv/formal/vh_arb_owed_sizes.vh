// Three requesters and two classes for the owed-grant proof, read ahead of the RTL as one unit
`include "vh_widths.vh"
`undef VH_RQ_N
`undef VH_RQ_W
`undef VH_QOS_N
`undef VH_QOS_W
`define VH_RQ_N 3
`define VH_RQ_W 2
`define VH_QOS_N 2
`define VH_QOS_W 1
