`timescale 1ns / 1ps

interface gv_axi_if (
    input logic clk,
    input logic rst_n
);
    logic         awvalid;
    logic         awready;
    logic [3:0]   awid;
    logic [39:0]  awaddr;
    logic [7:0]   awlen;
    logic [2:0]   awsize;
    logic [1:0]   awburst;
    logic         wvalid;
    logic         wready;
    logic [127:0] wdata;
    logic [15:0]  wstrb;
    logic         wlast;
    logic         bvalid;
    logic         bready;
    logic [3:0]   bid;
    logic [1:0]   bresp;
    logic         arvalid;
    logic         arready;
    logic [3:0]   arid;
    logic [39:0]  araddr;
    logic [7:0]   arlen;
    logic [2:0]   arsize;
    logic [1:0]   arburst;
    logic         rvalid;
    logic         rready;
    logic [3:0]   rid;
    logic [127:0] rdata;
    logic [1:0]   rresp;
    logic         rlast;
endinterface
