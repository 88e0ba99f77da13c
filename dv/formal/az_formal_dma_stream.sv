// Stream context ownership proof

module az_formal_dma_stream (
    input logic clk,
    input logic rst_n,
    input logic [95:0] reg_ep_in_cfg,
    input logic [95:0] reg_ep_out_cfg,
    input logic [95:0] reg_ep_in_ring_size,
    input logic [95:0] reg_ep_out_ring_size,
    input logic [191:0] reg_ep_in_ring_base,
    input logic [191:0] reg_ep_out_ring_base,
    input logic reg_doorbell_valid,
    input logic reg_doorbell_in,
    input logic [3:0] reg_doorbell_ep,
    input logic [31:0] reg_doorbell_value,
    input logic reg_ep_cmd_in,
    input logic [3:0] reg_ep_cmd_ep,
    input logic [4:0] reg_ep_cmd_bits,
    input logic [7:0] reg_ep_cmd_stream,
    input logic reg_ep_cmd_valid,
    input logic usb_reset,
    input logic [2:0] str_in_load,
    input logic [14:0] str_in_stream,
    input logic [2:0] str_out_load,
    input logic [14:0] str_out_stream,
    input logic [31:0] ring_closing,
    input logic [31:0] ring_idle,
    input logic [31:0] ring_empty,
    input logic [47:0] dma_ep_in_consumer,
    input logic [47:0] dma_ep_out_consumer,
    input logic out_desc_take,
    input logic [3:0] out_desc_ep,
    input logic out_desc_eot,
    input logic out_park,
    input logic out_boundary,
    input logic out_done_pop,
    input logic [3:0] out_done_code,
    input logic [2:0] epb_out_avail,
    input logic discard_ready,
    input logic ctx_rd_req_ready,
    input logic ctx_rd_valid,
    input logic [63:0] ctx_rd_data,
    input logic ctx_rd_last,
    input logic ctx_rd_err,
    input logic ctx_wr_req_ready,
    input logic ctx_wr_resp_valid,
    input logic ctx_wr_resp_err,
    input logic [2:0] str_in_rewind,
    input logic [71:0] dma_in_restart
);

  localparam integer EPS = 2;
  localparam logic [2:0] RING_EMPTY = 3'd0;
  localparam logic [2:0] RING_READ = 3'd2;
  localparam logic [2:0] RING_DRAIN = 3'd4;
  localparam logic [2:0] RING_WRITE = 3'd5;
  localparam logic [2:0] RING_WRITE_WAIT = 3'd6;
  localparam logic [2:0] RING_CLOSE = 3'd7;
  localparam logic [2:0] ACCESS_IDLE = 3'd0;

  logic dst_doorbell_valid;
  logic [4:0] dst_cmd_bits;
  logic [2:0] dst_in_unload;
  logic [2:0] dst_out_unload;
  logic [2:0] dst_in_empty;
  logic [2:0] dst_out_empty;
  logic [2:0] dst_ep_in_end;
  logic [2:0] dst_ep_out_end;
  logic [2:0] dst_out_transfer_end;
  logic [95:0] dst_in_ring_size;
  logic [95:0] dst_out_ring_size;
  logic [191:0] dst_in_ring_base;
  logic [191:0] dst_out_ring_base;
  logic [31:0] ring_hold;
  logic ring_load_valid;
  logic [4:0] ring_load_id;
  logic [15:0] ring_load_producer;
  logic [15:0] ring_load_consumer;
  logic [23:0] ring_load_offset;
  logic [15:0] ring_rewind;
  logic ring_clear_valid;
  logic [4:0] ring_clear_id;
  logic [31:0] ring_error;
  logic [31:0] ring_forget;
  logic [31:0] ring_close;
  logic discard_valid;
  logic [3:0] discard_ep;
  logic ctx_rd_req_valid;
  logic [63:0] ctx_rd_req_addr;
  logic ctx_wr_req_valid;
  logic [63:0] ctx_wr_req_addr;
  logic [63:0] ctx_wr_req_data;
  logic [1:0] dst_err_axi;
  logic [31:0] dst_err_axi_detail;

  az_dma_stream #(
      .IN_EPS(EPS),
      .OUT_EPS(EPS),
      .AXI_ADDR_W(64)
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
      .usb_reset(usb_reset),
      .dst_doorbell_valid(dst_doorbell_valid),
      .dst_cmd_bits(dst_cmd_bits),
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
      .dst_in_ring_size(dst_in_ring_size),
      .dst_out_ring_size(dst_out_ring_size),
      .dst_in_ring_base(dst_in_ring_base),
      .dst_out_ring_base(dst_out_ring_base),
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
      .out_park(out_park),
      .out_boundary(out_boundary),
      .out_done_pop(out_done_pop),
      .out_done_code(out_done_code),
      .epb_out_avail(epb_out_avail),
      .discard_valid(discard_valid),
      .discard_ep(discard_ep),
      .discard_ready(discard_ready),
      .ctx_rd_req_valid(ctx_rd_req_valid),
      .ctx_rd_req_ready(ctx_rd_req_ready),
      .ctx_rd_req_addr(ctx_rd_req_addr),
      .ctx_rd_valid(ctx_rd_valid),
      .ctx_rd_data(ctx_rd_data),
      .ctx_rd_last(ctx_rd_last),
      .ctx_rd_err(ctx_rd_err),
      .ctx_wr_req_valid(ctx_wr_req_valid),
      .ctx_wr_req_ready(ctx_wr_req_ready),
      .ctx_wr_req_addr(ctx_wr_req_addr),
      .ctx_wr_req_data(ctx_wr_req_data),
      .ctx_wr_resp_valid(ctx_wr_resp_valid),
      .ctx_wr_resp_err(ctx_wr_resp_err),
      .dst_err_axi(dst_err_axi),
      .dst_err_axi_detail(dst_err_axi_detail)
  );

  // Start from reset
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_n);
  end

  // Software keeps the configuration and the array bases still while the
  // endpoints run. The bases lie below 16 MB, which still carries into the
  // upper half of the entry sum.
  logic [ 95:0] in_cfg_q;
  logic [ 95:0] out_cfg_q;
  logic [191:0] in_base_q;
  logic [191:0] out_base_q;

  always_ff @(posedge clk) begin
    in_cfg_q   <= reg_ep_in_cfg;
    out_cfg_q  <= reg_ep_out_cfg;
    in_base_q  <= reg_ep_in_ring_base;
    out_base_q <= reg_ep_out_ring_base;
  end

  always_comb begin
    if (!init_q) begin
      assume (reg_ep_in_cfg == in_cfg_q && reg_ep_out_cfg == out_cfg_q);
      assume (reg_ep_in_ring_base == in_base_q && reg_ep_out_ring_base == out_base_q);
    end
    for (int ep = 0; ep <= EPS; ep++) begin
      assume (reg_ep_in_ring_base[64*ep+24+:40] == 40'd0);
      assume (reg_ep_out_ring_base[64*ep+24+:40] == 40'd0);
    end
  end

  // The memory answers only requests it has taken, one of each kind at a time
  logic rd_open_q;
  logic wr_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_open_q <= 1'b0;
      wr_open_q <= 1'b0;
    end else begin
      if (ctx_rd_req_valid && ctx_rd_req_ready) rd_open_q <= 1'b1;
      else if (ctx_rd_valid && ctx_rd_last) rd_open_q <= 1'b0;
      if (ctx_wr_req_valid && ctx_wr_req_ready) wr_open_q <= 1'b1;
      else if (ctx_wr_resp_valid) wr_open_q <= 1'b0;
    end
  end

  always_comb begin
    assume (!ctx_rd_valid || rd_open_q);
    assume (!ctx_wr_resp_valid || wr_open_q);
  end

  // Stream that the protocol side asked for when each ring left its empty step
  logic [4:0] asked_q[0:3];

  for (genvar n = 0; n < 4; n++) begin : g_ref
    localparam integer RING = (n < 2) ? n + 1 : n + 15;
    localparam integer EP = RING % 16;
    wire load_now = (RING < 16) ? str_in_load[EP] : str_out_load[EP];
    wire [4:0] stream_now = (RING < 16) ? str_in_stream[5*EP+:5] : str_out_stream[5*EP+:5];
    wire [59:0] base_now = (RING < 16) ? reg_ep_in_ring_base[64*EP+4+:60] :
        reg_ep_out_ring_base[64*EP+4+:60];
    wire [2:0] step = u_stream.step_q[RING];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) asked_q[n] <= 5'd0;
      else if (step == RING_EMPTY && load_now) asked_q[n] <= stream_now;
    end

    always_comb begin
      if (!init_q && rst_n) begin
        // A ring in its read step owns the read port, and one in its write step the write port
        a_read_owner :
        assert ((step == RING_READ) ==
                (u_stream.rd_step_q != ACCESS_IDLE && u_stream.rd_ring_q == RING[4:0]));
        a_write_owner :
        assert ((step == RING_WRITE_WAIT) ==
                (u_stream.wr_step_q != ACCESS_IDLE && u_stream.wr_ring_q == RING[4:0]));

        // A ring keeps the stream it was asked to load until it is empty again
        a_stream_kept : assert (step == RING_EMPTY || u_stream.stream_q[RING] == asked_q[n]);

        // Context reads and write-backs address the entry of that stream
        if (ctx_rd_req_valid && u_stream.rd_ring_q == RING[4:0]) begin
          a_read_entry : assert (ctx_rd_req_addr == {base_now + {55'd0, asked_q[n]} + 60'd1, 4'h0});
        end
        if (ctx_wr_req_valid && u_stream.wr_ring_q == RING[4:0]) begin
          a_write_entry :
          assert (ctx_wr_req_addr == {base_now + {55'd0, asked_q[n]} + 60'd1, 4'h8});
        end
      end
    end
  end

  // Rings that the build does not have stay empty, and only OUT rings close a descriptor.
  // An OUT ring writes its context back only after the close it asked for is done.
  for (genvar ring = 0; ring < 32; ring++) begin : g_ring
    logic [2:0] step_past_q;
    logic close_busy_q;
    always_ff @(posedge clk) begin
      step_past_q  <= u_stream.step_q[ring];
      close_busy_q <= ring_close[ring] || ring_closing[ring] || !ring_idle[ring];
    end
    always_comb begin
      if (!init_q && rst_n) begin
        if (ring != 1 && ring != 2 && ring != 17 && ring != 18) begin
          a_absent_empty : assert (u_stream.step_q[ring] == RING_EMPTY);
        end
        if (ring < 16) begin
          a_in_no_close : assert (u_stream.step_q[ring] != RING_CLOSE && !ring_close[ring]);
        end else begin
          a_out_closes :
          assert (!(step_past_q == RING_DRAIN && u_stream.step_q[ring] == RING_WRITE));
          a_close_done :
          assert (!(step_past_q == RING_CLOSE && u_stream.step_q[ring] == RING_WRITE) ||
                  !close_busy_q);
        end
      end
    end
  end

  // The address pipelines of both ports hold the entry of their ring's stream, and their
  // ring numbers stay inside the build. Port 0 reads contexts and port 1 writes them back.
  for (genvar port = 0; port < 2; port++) begin : g_port
    wire [2:0] step = port ? u_stream.wr_step_q : u_stream.rd_step_q;
    wire [4:0] ring = port ? u_stream.wr_ring_q : u_stream.rd_ring_q;
    wire [59:0] base = port ? u_stream.wr_base_q : u_stream.rd_base_q;
    wire [4:0] base_stream = port ? u_stream.wr_stream_q : u_stream.rd_stream_q;
    wire [16:0] low = port ? u_stream.wr_low_q : u_stream.rd_low_q;
    wire [43:0] high_next = port ? u_stream.wr_high_next_q : u_stream.rd_high_next_q;
    wire req_valid = port ? ctx_wr_req_valid : ctx_rd_req_valid;
    wire [63:0] req_addr = port ? ctx_wr_req_addr : ctx_rd_req_addr;
    wire open = port ? wr_open_q : rd_open_q;
    wire [3:0] offset = port ? 4'h8 : 4'h0;
    wire [59:0] array = u_stream.array_base[ring][63:4];
    wire [4:0] stream = u_stream.stream_q[ring];

    always_comb begin
      if (!init_q && rst_n) begin
        a_step_code : assert (step <= 3'd4);
        if (step >= 3'd2) begin
          a_base : assert (base == array && base_stream == stream);
        end
        if (step >= 3'd3) begin
          a_sum :
          assert (low == {1'b0, array[15:0]} + {12'd0, stream} + 17'd1 &&
                  high_next == array[59:16] + 44'd1);
        end
        if (step == 3'd4) begin
          a_addr : assert (req_addr == {array + {55'd0, stream} + 60'd1, offset});
        end
        a_valid : assert (!req_valid || step == 3'd4);
        a_open : assert (!open || (step == 3'd4 && !req_valid));
        a_ring :
        assert (step == ACCESS_IDLE || ring == 5'd1 || ring == 5'd2 || ring == 5'd17 ||
                ring == 5'd18);
      end
    end
  end

endmodule
