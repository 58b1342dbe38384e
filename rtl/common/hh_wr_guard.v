// Write-port guard for reset and the quiet interval.
module hh_wr_guard #(
    parameter ID_W   = 3,
    parameter DATA_W = 256
) (
    input  [         1:0] port_mode,
    input                 in_awvalid,
    output                in_awready,
    input  [        47:0] in_awaddr,
    input  [    ID_W-1:0] in_awid,
    input  [         7:0] in_awlen,
    input                 in_wvalid,
    output                in_wready,
    input  [  DATA_W-1:0] in_wdata,
    input  [DATA_W/8-1:0] in_wstrb,
    input                 in_wlast,
    output                in_bvalid,
    output [    ID_W-1:0] in_bid,
    output [         1:0] in_bresp,
    output                out_awvalid,
    input                 out_awready,
    output [        47:0] out_awaddr,
    output [    ID_W-1:0] out_awid,
    output [         7:0] out_awlen,
    output                out_wvalid,
    input                 out_wready,
    output [  DATA_W-1:0] out_wdata,
    output [DATA_W/8-1:0] out_wstrb,
    output                out_wlast,
    input                 out_bvalid,
    output                out_bready,
    input  [    ID_W-1:0] out_bid,
    input  [         1:0] out_bresp
);

  `include "hh_defs.vh"

  wire live = (port_mode == PORT_LIVE);
  wire quiet = (port_mode == PORT_QUIET);

  assign out_awvalid = live && in_awvalid;
  assign in_awready  = live && out_awready;
  assign out_awaddr  = in_awaddr;
  assign out_awid    = in_awid;
  assign out_awlen   = in_awlen;

  assign out_wvalid  = live && in_wvalid;
  assign in_wready   = live && out_wready;
  assign out_wdata   = in_wdata;
  assign out_wstrb   = in_wstrb;
  assign out_wlast   = in_wlast;

  // Clients always take their write responses.
  assign in_bvalid   = live && out_bvalid;
  assign out_bready  = quiet || live;
  assign in_bid      = out_bid;
  assign in_bresp    = out_bresp;

endmodule
