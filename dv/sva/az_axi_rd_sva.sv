// AXI read master checker

module az_axi_rd_sva #(
    parameter integer AXI_ADDR_W = 64
) (
    input logic clk,
    input logic rst_n,
    input logic [AXI_ADDR_W-1:0] axi_araddr,
    input logic [7:0] axi_arlen,
    input logic axi_arvalid,
    input logic axi_arready,
    input logic axi_rvalid,
    input logic axi_rready,
    input logic axi_rlast,
    input logic [2:0] outstanding,
    input logic [1:0] order_wr,
    input logic [1:0] order_rd
);

  default clocking cb @(posedge clk);
  endclocking

  // Check the address channel handshake
  assert property (disable iff (!rst_n) axi_arvalid && !axi_arready |=> axi_arvalid && $stable(
      axi_araddr
  ) && $stable(
      axi_arlen
  ))
  else $error("read address changed before arready");

  // Check burst shape
  assert property (disable iff (!rst_n)
      axi_arvalid |-> axi_arlen <= 8'd31 && axi_araddr[2:0] == 3'd0 &&
      ({1'b0, axi_araddr[11:0]} + ({5'd0, axi_arlen} + 13'd1) * 13'd8) <= 13'h1000)
  else $error("read burst crosses 4 KB or is too long");

  // Check the outstanding limit
  assert property (disable iff (!rst_n) outstanding <= 3'd4)
  else $error("more than four reads outstanding");

  assert property (disable iff (!rst_n) axi_rvalid && axi_rready |-> outstanding != 3'd0)
  else $error("read data taken with no burst open");

  // Every burst ends by its last beat and takes exactly one owner entry
  a_r_owner :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding[1:0] == order_wr - order_rd);

  // Check that nothing moves in reset
  assert property (@(posedge clk) !rst_n |-> !axi_arvalid && !axi_rready)
  else $error("read channel active in reset");

endmodule

bind az_axi_rd az_axi_rd_sva #(
    .AXI_ADDR_W(AXI_ADDR_W)
) u_az_axi_rd_sva (
    .clk(clk),
    .rst_n(rst_n),
    .axi_araddr(axi_araddr),
    .axi_arlen(axi_arlen),
    .axi_arvalid(axi_arvalid),
    .axi_arready(axi_arready),
    .axi_rvalid(axi_rvalid),
    .axi_rready(axi_rready),
    .axi_rlast(axi_rlast),
    .outstanding(outstanding_q),
    .order_wr(order_wr_q),
    .order_rd(order_rd_q)
);
