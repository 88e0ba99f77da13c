// AXI write master checker

module az_axi_wr_sva #(
    parameter integer AXI_ADDR_W = 64
) (
    input logic clk,
    input logic rst_n,
    input logic [AXI_ADDR_W-1:0] axi_awaddr,
    input logic [7:0] axi_awlen,
    input logic axi_awvalid,
    input logic axi_awready,
    input logic [63:0] axi_wdata,
    input logic [7:0] axi_wstrb,
    input logic axi_wlast,
    input logic axi_wvalid,
    input logic axi_wready,
    input logic axi_bvalid,
    input logic axi_bready,
    input logic [2:0] outstanding,
    input logic [1:0] b_wr,
    input logic [1:0] b_rd,
    input logic resp_valid
);

  default clocking cb @(posedge clk);
  endclocking

  int addresses_sent;
  int bursts_sent;
  int beats_in_burst;

  // Count addresses and finished data bursts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addresses_sent <= 0;
      bursts_sent <= 0;
      beats_in_burst <= 0;
    end else begin
      if (axi_awvalid && axi_awready) addresses_sent <= addresses_sent + 1;
      if (axi_wvalid && axi_wready) begin
        beats_in_burst <= axi_wlast ? 0 : beats_in_burst + 1;
        if (axi_wlast) bursts_sent <= bursts_sent + 1;
      end
    end
  end

  // Check the handshakes
  assert property (disable iff (!rst_n) axi_awvalid && !axi_awready |=> axi_awvalid && $stable(
      axi_awaddr
  ) && $stable(
      axi_awlen
  ))
  else $error("write address changed before awready");

  assert property (disable iff (!rst_n) axi_wvalid && !axi_wready |=> axi_wvalid && $stable(
      axi_wdata
  ) && $stable(
      axi_wstrb
  ) && $stable(
      axi_wlast
  ))
  else $error("write data changed before wready");

  // Check burst shape
  assert property (disable iff (!rst_n)
      axi_awvalid |-> axi_awlen <= 8'd31 && axi_awaddr[2:0] == 3'd0 &&
      ({1'b0, axi_awaddr[11:0]} + ({5'd0, axi_awlen} + 13'd1) * 13'd8) <= 13'h1000)
  else $error("write burst crosses 4 KB or is too long");

  assert property (disable iff (!rst_n) axi_wvalid |-> addresses_sent > bursts_sent)
  else $error("write data before its address");

  assert property (disable iff (!rst_n) axi_wvalid |-> beats_in_burst < 32)
  else $error("write burst longer than 32 beats");

  // Check the outstanding limit
  assert property (disable iff (!rst_n) outstanding <= 3'd4)
  else $error("more than four writes outstanding");

  // Every response takes exactly one owner entry and passes on once
  a_b_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      outstanding[1:0] == 2'(b_wr - b_rd + {1'b0, resp_valid}));

  a_b_once :
  assert property (@(posedge clk) disable iff (!rst_n) axi_bvalid && axi_bready |=> resp_valid);

  a_b_only :
  assert property (@(posedge clk) disable iff (!rst_n) !(axi_bvalid && axi_bready) |=> !resp_valid);

  assert property (@(posedge clk) !rst_n |-> !axi_awvalid && !axi_wvalid && !axi_bready)
  else $error("write channels active in reset");

endmodule

bind az_axi_wr az_axi_wr_sva #(
    .AXI_ADDR_W(AXI_ADDR_W)
) u_az_axi_wr_sva (
    .clk(clk),
    .rst_n(rst_n),
    .axi_awaddr(axi_awaddr),
    .axi_awlen(axi_awlen),
    .axi_awvalid(axi_awvalid),
    .axi_awready(axi_awready),
    .axi_wdata(axi_wdata),
    .axi_wstrb(axi_wstrb),
    .axi_wlast(axi_wlast),
    .axi_wvalid(axi_wvalid),
    .axi_wready(axi_wready),
    .axi_bvalid(axi_bvalid),
    .axi_bready(axi_bready),
    .outstanding(outstanding_q),
    .b_wr(b_wr_q),
    .b_rd(b_rd_q),
    .resp_valid(resp_valid)
);
