// DMA engines and AXI master

module az_dma #(
    parameter integer IN_EPS = 15,
    parameter integer OUT_EPS = 15,
    parameter integer STREAMS_EN = 1,
    parameter integer AXI_ID_W = 4,
    parameter integer AXI_ADDR_W = 64
) (
    input wire clk,
    input wire rst_n,

    // Register configuration and commands
    input wire [32*(IN_EPS+1)-1:0] reg_ep_in_cfg,
    input wire [32*(OUT_EPS+1)-1:0] reg_ep_out_cfg,
    input wire [32*(IN_EPS+1)-1:0] reg_ep_in_ring_size,
    input wire [32*(OUT_EPS+1)-1:0] reg_ep_out_ring_size,
    input wire [64*(IN_EPS+1)-1:0] reg_ep_in_ring_base,
    input wire [64*(OUT_EPS+1)-1:0] reg_ep_out_ring_base,
    input wire reg_doorbell_valid,
    input wire reg_doorbell_in,
    input wire [3:0] reg_doorbell_ep,
    input wire [31:0] reg_doorbell_value,
    input wire reg_ep_cmd_valid,
    input wire reg_ep_cmd_in,
    input wire [3:0] reg_ep_cmd_ep,
    input wire [4:0] reg_ep_cmd_bits,
    input wire ctl_setup_valid,
    input wire brg_ev_hot_reset,
    input wire brg_ev_warm_reset,
    input wire brg_ev_link_down,

    // Status to the registers
    output wire [16*(IN_EPS+1)-1:0] dma_ep_in_consumer,
    output wire [16*(OUT_EPS+1)-1:0] dma_ep_out_consumer,
    output wire [4*(IN_EPS+1)-1:0] dma_ep_in_halt,
    output wire [4*(OUT_EPS+1)-1:0] dma_ep_out_halt,
    output wire [IN_EPS:0] dma_ep_in_done,
    output wire [OUT_EPS:0] dma_ep_out_done,
    output wire [2:0] dma_err_axi,
    output wire [31:0] dma_err_axi_detail,
    output wire dma_err_desc,
    output wire [31:0] dma_err_desc_detail,

    // Stream contexts. A build without streams leaves their inputs unread.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [7:0] reg_ep_cmd_stream,
    input wire [IN_EPS:0] str_in_load,
    input wire [5*(IN_EPS+1)-1:0] str_in_stream,
    input wire [OUT_EPS:0] str_out_load,
    input wire [5*(OUT_EPS+1)-1:0] str_out_stream,
    input wire [IN_EPS:0] str_in_rewind,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire prot_in_ack_valid,
    input wire [3:0] prot_in_ack_ep,
    input wire [4:0] prot_in_ack_release,
    output wire [IN_EPS:0] dst_in_rewind_ok,
    output wire [IN_EPS:0] dst_in_unload,
    output wire [OUT_EPS:0] dst_out_unload,
    output wire [IN_EPS:0] dst_in_empty,
    output wire [OUT_EPS:0] dst_out_empty,
    output wire [IN_EPS:0] dst_ep_in_end,
    output wire [OUT_EPS:0] dst_ep_out_end,
    output wire [OUT_EPS:0] dst_out_transfer_end,

    // IN buffer fill
    input wire [IN_EPS:0] epb_in_space,
    output wire dib_valid,
    input wire dib_ready,
    output wire dib_commit,
    output wire [3:0] dib_ep,
    output wire [6:0] dib_word,
    output wire [63:0] dib_data,
    output wire [10:0] dib_len,
    output wire dib_eot,

    // Isochronous IN packets that left the buffer
    input wire epb_iso_done_valid,
    output wire dma_iso_done_ready,
    input wire [3:0] epb_iso_done_ep,
    input wire [10:0] epb_iso_done_len,
    input wire epb_iso_done_missed,
    output wire [IN_EPS:0] dma_iso_flush,

    // OUT buffer drain
    input wire [OUT_EPS:0] epb_out_avail,
    input wire [11*(OUT_EPS+1)-1:0] epb_out_len,
    output wire dob_valid,
    input wire dob_ready,
    output wire dob_release,
    output wire [3:0] dob_ep,
    output wire [6:0] dob_word,
    input wire dob_rdata_valid,
    input wire [63:0] dob_rdata,
    input wire dob_rdata_err,

    // AXI4 master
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
    output wire [63:0] axi_wdata,
    output wire [7:0] axi_wstrb,
    output wire axi_wlast,
    output wire axi_wvalid,
    input wire axi_wready,
    input wire [AXI_ID_W-1:0] axi_bid,
    input wire [1:0] axi_bresp,
    input wire axi_bvalid,
    output wire axi_bready,
    output wire [AXI_ID_W-1:0] axi_arid,
    output wire [AXI_ADDR_W-1:0] axi_araddr,
    output wire [7:0] axi_arlen,
    output wire [2:0] axi_arsize,
    output wire [1:0] axi_arburst,
    output wire axi_arlock,
    output wire [3:0] axi_arcache,
    output wire [2:0] axi_arprot,
    output wire axi_arvalid,
    input wire axi_arready,
    input wire [AXI_ID_W-1:0] axi_rid,
    input wire [63:0] axi_rdata,
    input wire [1:0] axi_rresp,
    input wire axi_rlast,
    input wire axi_rvalid,
    output wire axi_rready
);

  localparam integer WB_TAG_W = 7;

  wire fetch_req_valid;
  wire fetch_req_ready;
  wire [1:0] fetch_req_tag;
  wire [AXI_ADDR_W-1:0] fetch_req_addr;
  wire [5:0] fetch_req_beats;
  wire in_req_valid;
  wire in_req_ready;
  wire [AXI_ADDR_W-1:0] in_req_addr;
  wire [5:0] in_req_beats;
  wire rd_valid;
  wire rd_last;
  wire rd_err;
  wire rd_to_fetch;
  wire [63:0] rd_data;
  wire [1:0] rd_tag;
  wire in_rd_ready;

  wire wb_req_valid;
  wire wb_req_ready;
  wire [AXI_ADDR_W-1:0] wb_req_addr;
  wire [63:0] wb_req_data;
  wire [7:0] wb_req_strb;
  wire [WB_TAG_W-1:0] wb_req_tag;
  wire out_req_valid;
  wire out_req_ready;
  wire [AXI_ADDR_W-1:0] out_req_addr;
  wire [5:0] out_req_beats;
  wire wd_valid;
  wire wd_ready;
  wire [63:0] wd_data;
  wire [7:0] wd_strb;
  wire resp_valid;
  wire resp_err;
  wire resp_is_wb;
  wire [WB_TAG_W-1:0] resp_tag;

  wire in_desc_valid;
  wire in_desc_take;
  wire in_desc_eot;
  wire in_abort;
  wire in_release;
  wire [3:0] in_desc_ep;
  wire [63:0] in_desc_addr;
  wire [23:0] in_desc_len;
  wire [23:0] in_desc_skip;
  wire in_done_valid;
  wire in_done_ready;
  wire in_boundary;
  wire in_parkable;
  wire in_waiting;
  wire [23:0] in_moved;
  wire [IN_EPS:0] in_abort_ring;
  wire [3:0] in_done_code;
  wire [23:0] in_done_len;
  wire out_desc_valid;
  wire out_desc_take;
  // A build without streams has no use for the OUT end-of-transfer mark
  /* verilator lint_off UNUSEDSIGNAL */
  wire out_desc_eot;
  /* verilator lint_on UNUSEDSIGNAL */
  wire out_abort;
  wire out_release;
  wire [3:0] out_desc_ep;
  wire [63:0] out_desc_addr;
  wire [23:0] out_desc_len;
  wire out_done_valid;
  wire out_done_ready;
  wire out_boundary;
  wire out_parkable;
  wire [OUT_EPS:0] out_parked;
  wire [3:0] out_park_query_ep;
  wire [23:0] out_park_query_len;
  wire [OUT_EPS:0] out_abort_ring;
  wire [3:0] out_done_code;
  wire [23:0] out_done_len;

  // Descriptor engine view of the rings and its context port sharing
  wire [32*(IN_EPS+1)-1:0] desc_in_ring_size;
  wire [32*(OUT_EPS+1)-1:0] desc_out_ring_size;
  wire [64*(IN_EPS+1)-1:0] desc_in_ring_base;
  wire [64*(OUT_EPS+1)-1:0] desc_out_ring_base;
  wire desc_doorbell_valid;
  wire [4:0] desc_cmd_bits;
  wire [2:0] desc_err_axi;
  wire [31:0] desc_err_axi_detail;
  wire desc_fetch_valid;
  wire desc_fetch_ready;
  wire [AXI_ADDR_W-1:0] desc_fetch_addr;
  wire [5:0] desc_fetch_beats;
  wire desc_fetch_tag;
  wire desc_wb_valid;
  wire desc_wb_ready;
  wire [AXI_ADDR_W-1:0] desc_wb_addr;
  wire [63:0] desc_wb_data;
  wire [7:0] desc_wb_strb;
  wire [WB_TAG_W-2:0] desc_wb_tag;
  wire [31:0] ring_hold;
  wire ring_load_valid;
  wire [4:0] ring_load_id;
  wire [15:0] ring_load_producer;
  wire [15:0] ring_load_consumer;
  wire [23:0] ring_load_offset;
  wire [15:0] ring_rewind;
  // A build without streams writes no context and leaves the restart points unread
  /* verilator lint_off UNUSEDSIGNAL */
  wire [24*(IN_EPS+1)-1:0] dma_in_restart;
  /* verilator lint_on UNUSEDSIGNAL */
  wire ring_clear_valid;
  wire [4:0] ring_clear_id;
  wire [31:0] ring_error;
  // Builds with fewer endpoints use the low bits of each half only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] ring_forget;
  wire [31:0] ring_close;
  wire [31:0] ring_closing;
  /* verilator lint_on UNUSEDSIGNAL */
  wire out_dob_valid;
  wire out_dob_ready;
  wire out_dob_release;
  wire [3:0] out_dob_ep;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] ring_idle;
  wire [31:0] ring_empty;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (STREAMS_EN != 0) begin : g_streams
      wire ctx_rd_valid;
      wire ctx_rd_ready;
      wire [AXI_ADDR_W-1:0] ctx_rd_addr;
      wire ctx_wr_valid;
      wire ctx_wr_ready;
      wire [AXI_ADDR_W-1:0] ctx_wr_addr;
      wire [63:0] ctx_wr_data;
      wire [1:0] stream_err_axi;
      wire [31:0] stream_err_axi_detail;
      wire discard_valid;
      wire [3:0] discard_ep;
      wire discard_ready;

      az_dma_stream #(
          .IN_EPS(IN_EPS),
          .OUT_EPS(OUT_EPS),
          .AXI_ADDR_W(AXI_ADDR_W)
      ) u_stream (
          .clk(clk),
          .rst_n(rst_n),
          .reg_ep_in_cfg(reg_ep_in_cfg),
          .reg_ep_out_cfg(reg_ep_out_cfg),
          .reg_ep_in_ring_size(reg_ep_in_ring_size),
          .reg_ep_out_ring_size(reg_ep_out_ring_size),
          .reg_ep_in_ring_base(reg_ep_in_ring_base),
          .reg_ep_out_ring_base(reg_ep_out_ring_base),
          .reg_doorbell_valid(reg_doorbell_valid),
          .reg_doorbell_in(reg_doorbell_in),
          .reg_doorbell_ep(reg_doorbell_ep),
          .reg_doorbell_value(reg_doorbell_value),
          .reg_ep_cmd_in(reg_ep_cmd_in),
          .reg_ep_cmd_ep(reg_ep_cmd_ep),
          .reg_ep_cmd_bits(reg_ep_cmd_bits),
          .reg_ep_cmd_stream(reg_ep_cmd_stream),
          .reg_ep_cmd_valid(reg_ep_cmd_valid),
          .usb_reset(brg_ev_hot_reset | brg_ev_warm_reset | brg_ev_link_down),
          .dst_doorbell_valid(desc_doorbell_valid),
          .dst_cmd_bits(desc_cmd_bits),
          .str_in_load(str_in_load),
          .str_in_stream(str_in_stream),
          .str_out_load(str_out_load),
          .str_out_stream(str_out_stream),
          .str_in_rewind(str_in_rewind),
          .dst_in_unload(dst_in_unload),
          .dst_out_unload(dst_out_unload),
          .dst_in_empty(dst_in_empty),
          .dst_out_empty(dst_out_empty),
          .dst_ep_in_end(dst_ep_in_end),
          .dst_ep_out_end(dst_ep_out_end),
          .dst_out_transfer_end(dst_out_transfer_end),
          .dst_in_ring_size(desc_in_ring_size),
          .dst_out_ring_size(desc_out_ring_size),
          .dst_in_ring_base(desc_in_ring_base),
          .dst_out_ring_base(desc_out_ring_base),
          .ring_hold(ring_hold),
          .ring_load_valid(ring_load_valid),
          .ring_load_id(ring_load_id),
          .ring_load_producer(ring_load_producer),
          .ring_load_consumer(ring_load_consumer),
          .ring_load_offset(ring_load_offset),
          .ring_rewind(ring_rewind),
          .ring_clear_valid(ring_clear_valid),
          .ring_clear_id(ring_clear_id),
          .ring_error(ring_error),
          .ring_forget(ring_forget),
          .ring_close(ring_close),
          .ring_closing(ring_closing),
          .ring_idle(ring_idle),
          .ring_empty(ring_empty),
          .dma_ep_in_consumer(dma_ep_in_consumer),
          .dma_ep_out_consumer(dma_ep_out_consumer),
          .dma_in_restart(dma_in_restart),
          .out_desc_take(out_desc_take),
          .out_desc_ep(out_desc_ep),
          .out_desc_eot(out_desc_eot),
          .out_park(out_release & out_parkable),
          .out_boundary(out_boundary),
          .out_done_pop(out_done_valid & out_done_ready),
          .out_done_code(out_done_code),
          .epb_out_avail(epb_out_avail),
          .discard_valid(discard_valid),
          .discard_ep(discard_ep),
          .discard_ready(discard_ready),
          .ctx_rd_req_valid(ctx_rd_valid),
          .ctx_rd_req_ready(ctx_rd_ready),
          .ctx_rd_req_addr(ctx_rd_addr),
          .ctx_rd_valid(rd_valid & rd_to_fetch & rd_tag[1]),
          .ctx_rd_data(rd_data),
          .ctx_rd_last(rd_last),
          .ctx_rd_err(rd_err),
          .ctx_wr_req_valid(ctx_wr_valid),
          .ctx_wr_req_ready(ctx_wr_ready),
          .ctx_wr_req_addr(ctx_wr_addr),
          .ctx_wr_req_data(ctx_wr_data),
          .ctx_wr_resp_valid(resp_valid & resp_is_wb & resp_tag[WB_TAG_W-1]),
          .ctx_wr_resp_err(resp_err),
          .dst_err_axi(stream_err_axi),
          .dst_err_axi_detail(stream_err_axi_detail)
      );

      // Context accesses go ahead of descriptor traffic, which they rarely meet
      assign fetch_req_valid = ctx_rd_valid | desc_fetch_valid;
      assign fetch_req_addr = ctx_rd_valid ? ctx_rd_addr : desc_fetch_addr;
      assign fetch_req_beats = ctx_rd_valid ? 6'd2 : desc_fetch_beats;
      assign fetch_req_tag = ctx_rd_valid ? 2'b10 : {1'b0, desc_fetch_tag};
      assign ctx_rd_ready = fetch_req_ready;
      assign desc_fetch_ready = fetch_req_ready & ~ctx_rd_valid;
      assign wb_req_valid = ctx_wr_valid | desc_wb_valid;
      assign wb_req_addr = ctx_wr_valid ? ctx_wr_addr : desc_wb_addr;
      assign wb_req_data = ctx_wr_valid ? ctx_wr_data : desc_wb_data;
      assign wb_req_strb = ctx_wr_valid ? 8'hFC : desc_wb_strb;
      assign wb_req_tag = ctx_wr_valid ? {1'b1, {(WB_TAG_W - 1) {1'b0}}} : {1'b0, desc_wb_tag};
      assign ctx_wr_ready = wb_req_ready;
      assign desc_wb_ready = wb_req_ready & ~ctx_wr_valid;

      // Release discarded OUT packets when the OUT engine leaves the buffer port free
      assign dob_valid = out_dob_valid | discard_valid;
      assign dob_release = out_dob_valid ? out_dob_release : 1'b1;
      assign dob_ep = out_dob_valid ? out_dob_ep : discard_ep;
      assign out_dob_ready = dob_ready;
      assign discard_ready = dob_ready & ~out_dob_valid;

      // Count context errors with the ring engine's
      assign dma_err_axi = desc_err_axi + {1'b0, stream_err_axi};
      assign dma_err_axi_detail = (desc_err_axi == 3'd0 && stream_err_axi != 2'd0) ?
          stream_err_axi_detail : desc_err_axi_detail;
    end else begin : g_no_streams
      assign desc_in_ring_size = reg_ep_in_ring_size;
      assign desc_out_ring_size = reg_ep_out_ring_size;
      assign desc_in_ring_base = reg_ep_in_ring_base;
      assign desc_out_ring_base = reg_ep_out_ring_base;
      assign desc_doorbell_valid = reg_doorbell_valid;
      assign desc_cmd_bits = reg_ep_cmd_bits;
      assign ring_hold = 32'd0;
      assign ring_load_valid = 1'b0;
      assign ring_load_id = 5'd0;
      assign ring_load_producer = 16'd0;
      assign ring_load_consumer = 16'd0;
      assign ring_load_offset = 24'd0;
      assign ring_rewind = 16'd0;
      assign ring_clear_valid = 1'b0;
      assign ring_clear_id = 5'd0;
      assign ring_error = 32'd0;
      assign ring_forget = 32'd0;
      assign ring_close = 32'd0;
      assign dst_in_unload = {(IN_EPS + 1) {1'b0}};
      assign dst_out_unload = {(OUT_EPS + 1) {1'b0}};
      assign dst_in_empty = {(IN_EPS + 1) {1'b0}};
      assign dst_out_empty = {(OUT_EPS + 1) {1'b0}};
      assign dst_ep_in_end = {(IN_EPS + 1) {1'b0}};
      assign dst_ep_out_end = {(OUT_EPS + 1) {1'b0}};
      assign dst_out_transfer_end = {(OUT_EPS + 1) {1'b0}};
      assign dob_valid = out_dob_valid;
      assign dob_release = out_dob_release;
      assign dob_ep = out_dob_ep;
      assign out_dob_ready = dob_ready;
      assign fetch_req_valid = desc_fetch_valid;
      assign fetch_req_addr = desc_fetch_addr;
      assign fetch_req_beats = desc_fetch_beats;
      assign fetch_req_tag = {1'b0, desc_fetch_tag};
      assign desc_fetch_ready = fetch_req_ready;
      assign wb_req_valid = desc_wb_valid;
      assign wb_req_addr = desc_wb_addr;
      assign wb_req_data = desc_wb_data;
      assign wb_req_strb = desc_wb_strb;
      assign wb_req_tag = {1'b0, desc_wb_tag};
      assign desc_wb_ready = wb_req_ready;
      assign dma_err_axi = desc_err_axi;
      assign dma_err_axi_detail = desc_err_axi_detail;
    end
  endgenerate

  az_dma_desc #(
      .IN_EPS(IN_EPS),
      .OUT_EPS(OUT_EPS),
      .AXI_ADDR_W(AXI_ADDR_W),
      .WB_TAG_W(WB_TAG_W - 1)
  ) u_desc (
      .clk(clk),
      .rst_n(rst_n),
      .reg_ep_in_cfg(reg_ep_in_cfg),
      .reg_ep_out_cfg(reg_ep_out_cfg),
      .reg_ep_in_ring_size(desc_in_ring_size),
      .reg_ep_out_ring_size(desc_out_ring_size),
      .reg_ep_in_ring_base(desc_in_ring_base),
      .reg_ep_out_ring_base(desc_out_ring_base),
      .reg_doorbell_valid(desc_doorbell_valid),
      .reg_doorbell_in(reg_doorbell_in),
      .reg_doorbell_ep(reg_doorbell_ep),
      .reg_doorbell_value(reg_doorbell_value),
      .reg_ep_cmd_valid(reg_ep_cmd_valid),
      .reg_ep_cmd_in(reg_ep_cmd_in),
      .reg_ep_cmd_ep(reg_ep_cmd_ep),
      .reg_ep_cmd_bits(desc_cmd_bits),
      .ctl_setup_valid(ctl_setup_valid),
      .brg_ev_hot_reset(brg_ev_hot_reset),
      .brg_ev_warm_reset(brg_ev_warm_reset),
      .brg_ev_link_down(brg_ev_link_down),
      .epb_in_space(epb_in_space),
      .epb_out_avail(epb_out_avail),
      .ring_hold(ring_hold),
      .ring_load_valid(ring_load_valid),
      .ring_load_id(ring_load_id),
      .ring_load_producer(ring_load_producer),
      .ring_load_consumer(ring_load_consumer),
      .ring_load_offset(ring_load_offset),
      .ring_rewind(ring_rewind),
      .ring_clear_valid(ring_clear_valid),
      .ring_clear_id(ring_clear_id),
      .ring_error(ring_error),
      .ring_close(ring_close[16+OUT_EPS:16]),
      .ring_closing(ring_closing),
      .ring_idle(ring_idle),
      .ring_empty(ring_empty),
      .prot_in_ack_valid(prot_in_ack_valid),
      .prot_in_ack_ep(prot_in_ack_ep),
      .prot_in_ack_release(prot_in_ack_release),
      .in_commit(dib_valid & dib_ready & dib_commit),
      .in_commit_ep(dib_ep),
      .dma_in_restart(dma_in_restart),
      .dst_in_rewind_ok(dst_in_rewind_ok),
      .dma_ep_in_consumer(dma_ep_in_consumer),
      .dma_ep_out_consumer(dma_ep_out_consumer),
      .dma_ep_in_halt(dma_ep_in_halt),
      .dma_ep_out_halt(dma_ep_out_halt),
      .dma_ep_in_done(dma_ep_in_done),
      .dma_ep_out_done(dma_ep_out_done),
      .dma_err_axi(desc_err_axi),
      .dma_err_axi_detail(desc_err_axi_detail),
      .dma_err_desc(dma_err_desc),
      .dma_err_desc_detail(dma_err_desc_detail),
      .fetch_req_valid(desc_fetch_valid),
      .fetch_req_ready(desc_fetch_ready),
      .fetch_req_addr(desc_fetch_addr),
      .fetch_req_beats(desc_fetch_beats),
      .fetch_req_tag(desc_fetch_tag),
      .fetch_rd_valid(rd_valid & rd_to_fetch & ~rd_tag[1]),
      .fetch_rd_data(rd_data),
      .fetch_rd_last(rd_last),
      .fetch_rd_err(rd_err),
      .fetch_rd_tag(rd_tag[0]),
      .wb_req_valid(desc_wb_valid),
      .wb_req_ready(desc_wb_ready),
      .wb_req_addr(desc_wb_addr),
      .wb_req_data(desc_wb_data),
      .wb_req_strb(desc_wb_strb),
      .wb_req_tag(desc_wb_tag),
      .wb_resp_valid(resp_valid & resp_is_wb & ~resp_tag[WB_TAG_W-1]),
      .wb_resp_err(resp_err),
      .wb_resp_tag(resp_tag[WB_TAG_W-2:0]),
      .in_desc_valid(in_desc_valid),
      .in_desc_take(in_desc_take),
      .in_desc_ep(in_desc_ep),
      .in_desc_addr(in_desc_addr),
      .in_desc_len(in_desc_len),
      .in_desc_skip(in_desc_skip),
      .in_desc_eot(in_desc_eot),
      .in_abort(in_abort),
      .in_release(in_release),
      .in_abort_ring(in_abort_ring),
      .in_done_valid(in_done_valid),
      .in_done_ready(in_done_ready),
      .in_done_code(in_done_code),
      .in_done_len(in_done_len),
      .in_boundary(in_boundary),
      .in_parkable(in_parkable),
      .in_waiting(in_waiting),
      .in_moved(in_moved),
      .out_desc_valid(out_desc_valid),
      .out_desc_take(out_desc_take),
      .out_desc_ep(out_desc_ep),
      .out_desc_addr(out_desc_addr),
      .out_desc_len(out_desc_len),
      .out_desc_eot(out_desc_eot),
      .out_abort(out_abort),
      .out_release(out_release),
      .out_abort_ring(out_abort_ring),
      .out_done_valid(out_done_valid),
      .out_done_ready(out_done_ready),
      .out_done_code(out_done_code),
      .out_done_len(out_done_len),
      .out_boundary(out_boundary),
      .out_parkable(out_parkable),
      .out_parked(out_parked),
      .out_park_query_ep(out_park_query_ep),
      .out_park_query_len(out_park_query_len),
      .epb_iso_done_valid(epb_iso_done_valid),
      .dma_iso_done_ready(dma_iso_done_ready),
      .epb_iso_done_ep(epb_iso_done_ep),
      .epb_iso_done_len(epb_iso_done_len),
      .epb_iso_done_missed(epb_iso_done_missed),
      .dma_iso_flush(dma_iso_flush)
  );

  az_dma_in #(
      .IN_EPS(IN_EPS),
      .AXI_ADDR_W(AXI_ADDR_W)
  ) u_in (
      .clk(clk),
      .rst_n(rst_n),
      .reg_ep_in_cfg(reg_ep_in_cfg),
      .desc_valid(in_desc_valid),
      .desc_take(in_desc_take),
      .desc_ep(in_desc_ep),
      .desc_addr(in_desc_addr),
      .desc_len(in_desc_len),
      .desc_skip(in_desc_skip),
      .desc_eot(in_desc_eot),
      .abort_ep(in_abort),
      .release_ep(in_release),
      .abort_ring(in_abort_ring | ring_forget[IN_EPS:0]),
      .done_valid(in_done_valid),
      .done_ready(in_done_ready),
      .done_code(in_done_code),
      .done_len(in_done_len),
      .boundary(in_boundary),
      .parkable(in_parkable),
      .waiting(in_waiting),
      .moved(in_moved),
      .data_req_valid(in_req_valid),
      .data_req_ready(in_req_ready),
      .data_req_addr(in_req_addr),
      .data_req_beats(in_req_beats),
      .rd_valid(rd_valid & ~rd_to_fetch),
      .rd_ready(in_rd_ready),
      .rd_data(rd_data),
      .rd_last(rd_last),
      .rd_err(rd_err),
      .epb_in_space(epb_in_space),
      .dib_valid(dib_valid),
      .dib_ready(dib_ready),
      .dib_commit(dib_commit),
      .dib_ep(dib_ep),
      .dib_word(dib_word),
      .dib_data(dib_data),
      .dib_len(dib_len),
      .dib_eot(dib_eot)
  );

  az_dma_out #(
      .OUT_EPS(OUT_EPS),
      .AXI_ADDR_W(AXI_ADDR_W)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .reg_ep_out_cfg(reg_ep_out_cfg),
      .desc_valid(out_desc_valid),
      .desc_take(out_desc_take),
      .desc_ep(out_desc_ep),
      .desc_addr(out_desc_addr),
      .desc_len(out_desc_len),
      .abort_ep(out_abort),
      .release_ep(out_release),
      .abort_ring(out_abort_ring | ring_forget[16+OUT_EPS:16]),
      .done_valid(out_done_valid),
      .done_ready(out_done_ready),
      .done_code(out_done_code),
      .done_len(out_done_len),
      .boundary(out_boundary),
      .parkable(out_parkable),
      .parked(out_parked),
      .park_query_ep(out_park_query_ep),
      .park_query_len(out_park_query_len),
      .epb_out_avail(epb_out_avail),
      .epb_out_len(epb_out_len),
      .dob_valid(out_dob_valid),
      .dob_ready(out_dob_ready),
      .dob_release(out_dob_release),
      .dob_ep(out_dob_ep),
      .dob_word(dob_word),
      .dob_rdata_valid(dob_rdata_valid),
      .dob_rdata(dob_rdata),
      .dob_rdata_err(dob_rdata_err),
      .data_req_valid(out_req_valid),
      .data_req_ready(out_req_ready),
      .data_req_addr(out_req_addr),
      .data_req_beats(out_req_beats),
      .wd_valid(wd_valid),
      .wd_ready(wd_ready),
      .wd_data(wd_data),
      .wd_strb(wd_strb),
      .resp_valid(resp_valid & ~resp_is_wb),
      .resp_err(resp_err)
  );

  az_axi_rd #(
      .AXI_ID_W(AXI_ID_W),
      .AXI_ADDR_W(AXI_ADDR_W),
      .TAG_W(2)
  ) u_axi_rd (
      .clk(clk),
      .rst_n(rst_n),
      .fetch_req_valid(fetch_req_valid),
      .fetch_req_ready(fetch_req_ready),
      .fetch_req_addr(fetch_req_addr),
      .fetch_req_beats(fetch_req_beats),
      .fetch_req_tag(fetch_req_tag),
      .data_req_valid(in_req_valid),
      .data_req_ready(in_req_ready),
      .data_req_addr(in_req_addr),
      .data_req_beats(in_req_beats),
      .data_req_tag(2'd0),
      .rd_valid(rd_valid),
      .rd_fetch_ready(1'b1),
      .rd_data_ready(in_rd_ready),
      .rd_data(rd_data),
      .rd_last(rd_last),
      .rd_err(rd_err),
      .rd_to_fetch(rd_to_fetch),
      .rd_tag(rd_tag),
      .rd_idle(),
      .axi_arid(axi_arid),
      .axi_araddr(axi_araddr),
      .axi_arlen(axi_arlen),
      .axi_arsize(axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_arlock(axi_arlock),
      .axi_arcache(axi_arcache),
      .axi_arprot(axi_arprot),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_rid(axi_rid),
      .axi_rdata(axi_rdata),
      .axi_rresp(axi_rresp),
      .axi_rlast(axi_rlast),
      .axi_rvalid(axi_rvalid),
      .axi_rready(axi_rready)
  );

  az_axi_wr #(
      .AXI_ID_W(AXI_ID_W),
      .AXI_ADDR_W(AXI_ADDR_W),
      .TAG_W(WB_TAG_W)
  ) u_axi_wr (
      .clk(clk),
      .rst_n(rst_n),
      .wb_req_valid(wb_req_valid),
      .wb_req_ready(wb_req_ready),
      .wb_req_addr(wb_req_addr),
      .wb_req_data(wb_req_data),
      .wb_req_strb(wb_req_strb),
      .wb_req_tag(wb_req_tag),
      .data_req_valid(out_req_valid),
      .data_req_ready(out_req_ready),
      .data_req_addr(out_req_addr),
      .data_req_beats(out_req_beats),
      .data_req_tag({WB_TAG_W{1'b0}}),
      .wd_valid(wd_valid),
      .wd_ready(wd_ready),
      .wd_data(wd_data),
      .wd_strb(wd_strb),
      .resp_valid(resp_valid),
      .resp_err(resp_err),
      .resp_is_wb(resp_is_wb),
      .resp_tag(resp_tag),
      .wr_idle(),
      .axi_awid(axi_awid),
      .axi_awaddr(axi_awaddr),
      .axi_awlen(axi_awlen),
      .axi_awsize(axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awlock(axi_awlock),
      .axi_awcache(axi_awcache),
      .axi_awprot(axi_awprot),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_wdata(axi_wdata),
      .axi_wstrb(axi_wstrb),
      .axi_wlast(axi_wlast),
      .axi_wvalid(axi_wvalid),
      .axi_wready(axi_wready),
      .axi_bid(axi_bid),
      .axi_bresp(axi_bresp),
      .axi_bvalid(axi_bvalid),
      .axi_bready(axi_bready)
  );

endmodule
