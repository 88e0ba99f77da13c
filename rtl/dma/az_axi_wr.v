// AXI write master

module az_axi_wr #(
    parameter integer AXI_ID_W   = 4,
    parameter integer AXI_ADDR_W = 64,
    parameter integer TAG_W      = 12
) (
    input wire clk,
    input wire rst_n,

    // Single-beat status write-backs, served first
    input wire wb_req_valid,
    output wire wb_req_ready,
    input wire [AXI_ADDR_W-1:0] wb_req_addr,
    input wire [63:0] wb_req_data,
    input wire [7:0] wb_req_strb,
    input wire [TAG_W-1:0] wb_req_tag,

    // Buffer data bursts
    input wire data_req_valid,
    output wire data_req_ready,
    input wire [AXI_ADDR_W-1:0] data_req_addr,
    input wire [5:0] data_req_beats,
    input wire [TAG_W-1:0] data_req_tag,

    // Write data of the data bursts, in request order
    input wire wd_valid,
    output wire wd_ready,
    input wire [63:0] wd_data,
    input wire [7:0] wd_strb,

    // Write responses in request order
    output wire resp_valid,
    output wire resp_err,
    output wire resp_is_wb,
    output wire [TAG_W-1:0] resp_tag,
    output wire wr_idle,

    // AXI write address
    output wire [AXI_ID_W-1:0] axi_awid,
    output wire [AXI_ADDR_W-1:0] axi_awaddr,
    output wire [7:0] axi_awlen,
    output wire [2:0] axi_awsize,
    output wire [1:0] axi_awburst,
    output wire axi_awlock,
    output wire [3:0] axi_awcache,
    output wire [2:0] axi_awprot,
    output wire axi_awvalid,
    input wire axi_awready,

    // AXI write data
    output wire [63:0] axi_wdata,
    output wire [7:0] axi_wstrb,
    output wire axi_wlast,
    output wire axi_wvalid,
    input wire axi_wready,

    // AXI write response
    /* verilator lint_off UNUSEDSIGNAL */
    // Every write uses ID 0, so the returned ID carries no information
    input wire [AXI_ID_W-1:0] axi_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [1:0] axi_bresp,
    input wire axi_bvalid,
    output wire axi_bready
);

  localparam integer MAX_OUTSTANDING = 4;
  localparam integer COUNT_W = 3;
  localparam integer W_ENTRY_W = 1 + 6 + 64 + 8;
  localparam integer B_ENTRY_W = 1 + TAG_W;
  localparam [2:0] SIZE_8_BYTES = 3'd3;
  localparam [1:0] BURST_INCR = 2'b01;
  localparam [3:0] CACHE_BUFFERABLE = 4'b0011;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam [1:0] RESP_DECERR = 2'b11;

  reg aw_valid_q;
  reg [AXI_ADDR_W-1:0] aw_addr_q;
  reg [7:0] aw_len_q;
  reg [COUNT_W-1:0] outstanding_q;
  reg [COUNT_W-1:0] w_open_q;

  reg [W_ENTRY_W-1:0] w_order_q[0:MAX_OUTSTANDING-1];
  reg [1:0] w_wr_q;
  reg [1:0] w_rd_q;
  reg [B_ENTRY_W-1:0] b_order_q[0:MAX_OUTSTANDING-1];
  reg [1:0] b_wr_q;
  reg [1:0] b_rd_q;
  reg [5:0] w_beat_q;

  // Two-entry output buffer, so wready only moves its read pointer
  reg [63:0] w_buf_data_q[0:1];
  reg [7:0] w_buf_strb_q[0:1];
  reg [1:0] w_buf_last_q;
  reg w_buf_wr_q;
  reg w_buf_rd_q;
  reg [1:0] w_buf_valid_q;
  reg b_valid_q;
  reg b_err_q;
  reg [B_ENTRY_W-1:0] b_entry_q;

  // Accept a burst while fewer than four are open
  // The address register must be empty, so awready never reaches the request side
  wire slot_free = (outstanding_q < MAX_OUTSTANDING[COUNT_W-1:0]) & ~aw_valid_q;
  assign wb_req_ready   = slot_free;
  assign data_req_ready = slot_free & ~wb_req_valid;
  wire take_wb = wb_req_valid & wb_req_ready;
  wire take_data = data_req_valid & data_req_ready;
  wire take = take_wb | take_data;

  wire aw_done = aw_valid_q & axi_awready;
  wire b_done = axi_bvalid & axi_bready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      aw_addr_q  <= {AXI_ADDR_W{1'b0}};
      aw_len_q   <= 8'd0;
    end else if (take) begin
      aw_valid_q <= 1'b1;
      aw_addr_q  <= take_wb ? wb_req_addr : data_req_addr;
      aw_len_q   <= take_wb ? 8'd0 : {2'b00, data_req_beats - 6'd1};
    end else if (axi_awready) begin
      aw_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      w_order_q[w_wr_q] <= {take_wb, take_wb ? 6'd1 : data_req_beats, wb_req_data, wb_req_strb};
      b_order_q[b_wr_q] <= {take_wb, take_wb ? wb_req_tag : data_req_tag};
    end
  end

  // Send write data only for bursts whose address has gone
  wire [W_ENTRY_W-1:0] w_head = w_order_q[w_rd_q];
  wire head_inline = w_head[W_ENTRY_W-1];
  wire [5:0] head_beats = w_head[72+:6];
  wire w_allowed = (w_open_q != {COUNT_W{1'b0}});
  wire w_slot_free = ~w_buf_valid_q[w_buf_wr_q];
  wire head_last = (w_beat_q == head_beats - 6'd1);
  wire w_load = w_allowed & w_slot_free & (head_inline | wd_valid);
  wire w_burst_end = w_load & head_last;
  wire w_pop = w_buf_valid_q[w_buf_rd_q] & axi_wready;

  assign wd_ready = w_allowed & w_slot_free & ~head_inline;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_buf_last_q <= 2'b00;
      w_buf_wr_q <= 1'b0;
      w_buf_rd_q <= 1'b0;
      w_buf_valid_q <= 2'b00;
      w_beat_q <= 6'd0;
    end else begin
      if (w_load) begin
        w_buf_last_q[w_buf_wr_q] <= head_last;
        w_buf_wr_q <= ~w_buf_wr_q;
        w_beat_q <= head_last ? 6'd0 : w_beat_q + 6'd1;
      end
      if (w_pop) w_buf_rd_q <= ~w_buf_rd_q;
      // Keep a valid flag per entry, so WREADY reaches each flag through one gate
      if (w_pop) w_buf_valid_q[w_buf_rd_q] <= 1'b0;
      if (w_load) w_buf_valid_q[w_buf_wr_q] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (w_load) begin
      w_buf_data_q[w_buf_wr_q] <= head_inline ? w_head[8+:64] : wd_data;
      w_buf_strb_q[w_buf_wr_q] <= head_inline ? w_head[7:0] : wd_strb;
    end
  end

  // Count open bursts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= {COUNT_W{1'b0}};
      w_open_q <= {COUNT_W{1'b0}};
      w_wr_q <= 2'd0;
      w_rd_q <= 2'd0;
      b_wr_q <= 2'd0;
      b_rd_q <= 2'd0;
    end else begin
      // Count a response off its registered copy, so BVALID reaches no counter
      if (take && !b_valid_q) outstanding_q <= outstanding_q + 3'd1;
      else if (!take && b_valid_q) outstanding_q <= outstanding_q - 3'd1;
      if (aw_done && !w_burst_end) w_open_q <= w_open_q + 3'd1;
      else if (!aw_done && w_burst_end) w_open_q <= w_open_q - 3'd1;
      if (take) begin
        w_wr_q <= w_wr_q + 2'd1;
        b_wr_q <= b_wr_q + 2'd1;
      end
      if (w_burst_end) w_rd_q <= w_rd_q + 2'd1;
      if (b_done) b_rd_q <= b_rd_q + 2'd1;
    end
  end

  wire [B_ENTRY_W-1:0] b_head = b_order_q[b_rd_q];

  assign axi_awid = {AXI_ID_W{1'b0}};
  assign axi_awaddr = aw_addr_q;
  assign axi_awlen = aw_len_q;
  assign axi_awsize = SIZE_8_BYTES;
  assign axi_awburst = BURST_INCR;
  assign axi_awlock = 1'b0;
  assign axi_awcache = CACHE_BUFFERABLE;
  assign axi_awprot = 3'b000;
  assign axi_awvalid = aw_valid_q;

  assign axi_wvalid = w_buf_valid_q[w_buf_rd_q];
  assign axi_wdata = w_buf_data_q[w_buf_rd_q];
  assign axi_wstrb = w_buf_strb_q[w_buf_rd_q];
  assign axi_wlast = w_buf_last_q[w_buf_rd_q];

  // Take every response and pass it on a cycle later. The error flag and the
  // owner load in every cycle and count only beside resp_valid, so BVALID
  // reaches one flop and the owner pointer, not their enables. The count of
  // open bursts drops a cycle late, which only keeps BREADY high a cycle
  // longer after the last response.
  assign axi_bready = (outstanding_q != {COUNT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_err_q   <= 1'b0;
      b_entry_q <= {B_ENTRY_W{1'b0}};
    end else begin
      b_valid_q <= b_done;
      b_err_q   <= (axi_bresp == RESP_SLVERR) | (axi_bresp == RESP_DECERR);
      b_entry_q <= b_head;
    end
  end

  assign resp_valid = b_valid_q;
  assign resp_err = b_err_q;
  assign resp_is_wb = b_entry_q[B_ENTRY_W-1];
  assign resp_tag = b_entry_q[TAG_W-1:0];
  assign wr_idle = (outstanding_q == {COUNT_W{1'b0}}) & ~b_valid_q;

endmodule
