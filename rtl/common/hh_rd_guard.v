// Read-port guard for reset and the quiet interval.
module hh_rd_guard #(
    parameter ID_W   = 5,
    parameter DATA_W = 1024
) (
    input  [       1:0] port_mode,
    input               in_arvalid,
    output              in_arready,
    input  [      47:0] in_araddr,
    input  [  ID_W-1:0] in_arid,
    input  [       7:0] in_arlen,
    output              in_rvalid,
    output [  ID_W-1:0] in_rid,
    output [DATA_W-1:0] in_rdata,
    output [       1:0] in_rresp,
    output              in_rlast,
    input               in_rready,
    output              out_arvalid,
    input               out_arready,
    output [      47:0] out_araddr,
    output [  ID_W-1:0] out_arid,
    output [       7:0] out_arlen,
    input               out_rvalid,
    output              out_rready,
    input  [  ID_W-1:0] out_rid,
    input  [DATA_W-1:0] out_rdata,
    input  [       1:0] out_rresp,
    input               out_rlast
);

  `include "hh_defs.vh"

  // The mode comes from flops in hh_cmd, gated by the synchronized reset.
  wire live = (port_mode == PORT_LIVE);
  wire quiet = (port_mode == PORT_QUIET);

  assign out_arvalid = live && in_arvalid;
  assign in_arready  = live && out_arready;
  assign out_araddr  = in_araddr;
  assign out_arid    = in_arid;
  assign out_arlen   = in_arlen;

  assign in_rvalid   = live && out_rvalid;
  assign out_rready  = quiet || (live && in_rready);
  assign in_rid      = out_rid;
  assign in_rdata    = out_rdata;
  assign in_rresp    = out_rresp;
  assign in_rlast    = out_rlast;

endmodule
