// Ring indices and status

module az_dma_desc_index #(
    parameter integer IN_EPS  = 15,
    parameter integer OUT_EPS = 15
) (
    input wire clk,
    input wire rst_n,

    // Ring configuration, doorbells and commands
    input wire [31:0] ring_present,
    input wire [31:0] ring_enabled,
    input wire [31:0] abort_request,
    input wire [31:0] clear_halt_ring,
    input wire ctl_setup_valid,
    input wire [31:0] ring_retiring,
    input wire [31:0] park_abort,
    input wire reg_doorbell_valid,
    input wire [4:0] doorbell_ring,
    input wire [15:0] doorbell_index,

    // Completions, their write-backs and the channels
    input wire wb_take,
    input wire late_take,
    input wire [4:0] wb_ring,
    input wire [3:0] wb_code,
    input wire [15:0] wb_next,
    input wire iso_hold,
    input wire [15:0] iso_next,
    input wire [1:0] chan_active,
    input wire [7:0] chan_ep_all,
    input wire [1:0] chan_fetch_error,
    input wire [1:0] chan_desc_error,
    input wire resp_valid,
    input wire resp_err,
    input wire [4:0] resp_ring,
    input wire resp_ioc,

    // Stream rings
    input wire ring_load_valid,
    input wire [4:0] ring_load_id,
    input wire [15:0] ring_load_producer,
    input wire [15:0] ring_load_consumer,
    input wire ring_clear_valid,
    input wire [4:0] ring_clear_id,
    input wire [15:0] in_forget,
    input wire [4*16-1:0] in_forget_held,
    input wire [31:0] ring_error,
    output wire [31:0] ring_idle,
    output wire [31:0] ring_empty,

    // Indices and state of every ring
    output wire [16*32-1:0] producer_all,
    output wire [16*32-1:0] dequeue_all,
    output reg [31:0] ring_pending,
    output reg [31:0] halted_q,
    output reg [31:0] enabled_q,

    // Status to the registers
    output wire [16*(IN_EPS+1)-1:0] dma_ep_in_consumer,
    output wire [16*(OUT_EPS+1)-1:0] dma_ep_out_consumer,
    output wire [4*(IN_EPS+1)-1:0] dma_ep_in_halt,
    output wire [4*(OUT_EPS+1)-1:0] dma_ep_out_halt,
    output reg [IN_EPS:0] dma_ep_in_done,
    output reg [OUT_EPS:0] dma_ep_out_done,
    output reg [2:0] dma_err_axi,
    output reg [31:0] dma_err_axi_detail,
    output reg dma_err_desc,
    output reg [31:0] dma_err_desc_detail
);

  localparam integer RINGS = 32;

  // Completion codes and halt causes
  localparam [3:0] CODE_ABORTED = 4'd3;
  localparam [3:0] CODE_DATA_ERROR = 4'd4;
  localparam [3:0] CODE_AXI_ERROR = 4'd5;
  localparam [3:0] CODE_DESC_ERROR = 4'd6;
  localparam [2:0] HALT_NONE = 3'd0;
  localparam [2:0] HALT_AXI = 3'd1;
  localparam [2:0] HALT_DESC = 3'd2;
  localparam [2:0] HALT_ECC = 3'd3;
  localparam [2:0] HALT_ABORT = 3'd4;

  genvar ring;
  integer scan;

  reg [15:0] producer_q[0:RINGS-1];
  reg [15:0] dequeue_q[0:RINGS-1];
  reg [15:0] consumer_q[0:RINGS-1];
  // Rings that a small build does not have are never read
  /* verilator lint_off UNUSEDSIGNAL */
  reg [RINGS-1:0] halt_shown_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [2:0] cause_q[0:RINGS-1];

  wire [3:0] chan_ep[0:1];
  assign chan_ep[0] = chan_ep_all[3:0];
  assign chan_ep[1] = chan_ep_all[7:4];

  // Builds with fewer endpoints use the low bits only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] resp_onehot = 16'd1 << resp_ring[3:0];
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (ring = 0; ring < RINGS; ring = ring + 1) begin : g_flat
      assign producer_all[16*ring+:16] = producer_q[ring];
      assign dequeue_all[16*ring+:16]  = dequeue_q[ring];
    end
  endgenerate

  function automatic [2:0] halt_cause;
    input [3:0] code;
    begin
      case (code)
        CODE_AXI_ERROR: halt_cause = HALT_AXI;
        CODE_DESC_ERROR: halt_cause = HALT_DESC;
        CODE_DATA_ERROR: halt_cause = HALT_ECC;
        CODE_ABORTED: halt_cause = HALT_ABORT;
        default: halt_cause = HALT_NONE;
      endcase
    end
  endfunction

  // Clear only a halt that shows, and let a new SETUP clear a shown halt of the EP0 rings too
  reg [RINGS-1:0] halt_clear;
  always @(*) begin
    for (scan = 0; scan < RINGS; scan = scan + 1) begin
      halt_clear[scan] = (clear_halt_ring[scan] && halt_shown_q[scan] && !park_abort[scan] &&
          !ring_retiring[scan]) ||
          (ctl_setup_valid && scan[3:0] == 4'd0 && halt_shown_q[scan]);
    end
  end

  // Ring has descriptors to serve
  always @(*) begin
    for (scan = 0; scan < RINGS; scan = scan + 1) begin
      ring_pending[scan] = ring_present[scan] & (producer_q[scan] != dequeue_q[scan]);
    end
  end

  // Stream IN ring holds completions that its abort writes as aborted
  reg [RINGS-1:0] ring_held;
  integer held_scan;
  always @(*) begin
    ring_held = {RINGS{1'b0}};
    for (held_scan = 0; held_scan < 16; held_scan = held_scan + 1) begin
      ring_held[held_scan] = in_forget_held[4*held_scan+:4] != 4'd0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (scan = 0; scan < RINGS; scan = scan + 1) begin
        producer_q[scan] <= 16'd0;
        dequeue_q[scan]  <= 16'd0;
        consumer_q[scan] <= 16'd0;
        cause_q[scan]    <= HALT_NONE;
      end
      halted_q  <= {RINGS{1'b0}};
      enabled_q <= {RINGS{1'b0}};
    end else begin
      enabled_q <= ring_enabled;

      if (reg_doorbell_valid) producer_q[doorbell_ring] <= doorbell_index;

      // Advance the dequeue index at completion
      if (wb_take && !late_take) begin
        dequeue_q[wb_ring] <= wb_next;
      end
      if (iso_hold) dequeue_q[{1'b0, chan_ep[0]}] <= iso_next;

      // Advance CONSUMER once the status is in memory
      if (resp_valid) consumer_q[resp_ring] <= consumer_q[resp_ring] + 16'd1;

      for (scan = 0; scan < RINGS; scan = scan + 1) begin
        if (halt_clear[scan]) begin
          halted_q[scan] <= 1'b0;
          cause_q[scan]  <= HALT_NONE;
        end
        if (abort_request[scan] && (ring_pending[scan] || ring_held[scan] ||
            (chan_active[scan/16] && chan_ep[scan/16] == scan[3:0]))) begin
          halted_q[scan] <= 1'b1;
          cause_q[scan]  <= HALT_ABORT;
        end
      end

      // Halt on an erroneous completion, fetch or write-back
      // The aborted completions that a new SETUP causes leave the EP0 rings running
      if (wb_take && !late_take && halt_cause(
              wb_code
          ) != HALT_NONE && !halted_q[wb_ring] &&
              !(wb_code == CODE_ABORTED && ring_retiring[wb_ring])) begin
        halted_q[wb_ring] <= 1'b1;
        cause_q[wb_ring]  <= halt_cause(wb_code);
      end
      if (chan_fetch_error[0] && !halted_q[{1'b0, chan_ep[0]}]) begin
        halted_q[{1'b0, chan_ep[0]}] <= 1'b1;
        cause_q[{1'b0, chan_ep[0]}]  <= HALT_AXI;
      end
      if (chan_fetch_error[1] && !halted_q[{1'b1, chan_ep[1]}]) begin
        halted_q[{1'b1, chan_ep[1]}] <= 1'b1;
        cause_q[{1'b1, chan_ep[1]}]  <= HALT_AXI;
      end
      if (resp_valid && resp_err && !halted_q[resp_ring]) begin
        halted_q[resp_ring] <= 1'b1;
        cause_q[resp_ring]  <= HALT_AXI;
      end

      // Stream rings take their indices from the context, and an error of
      // the context access halts them
      if (ring_load_valid) begin
        producer_q[ring_load_id] <= ring_load_producer;
        dequeue_q[ring_load_id]  <= ring_load_consumer;
        consumer_q[ring_load_id] <= ring_load_consumer;
      end
      if (ring_clear_valid) producer_q[ring_clear_id] <= consumer_q[ring_clear_id];

      // Take back the held completions of a rewound IN stream ring, whose
      // descriptors are sent again after its next load
      for (scan = 0; scan < 16; scan = scan + 1) begin
        if (in_forget[scan]) begin
          dequeue_q[scan] <= dequeue_q[scan] - {12'd0, in_forget_held[4*scan+:4]};
        end
      end
      for (scan = 0; scan < RINGS; scan = scan + 1) begin
        if (ring_error[scan] && (!halted_q[scan] || halt_clear[scan])) begin
          halted_q[scan] <= 1'b1;
          cause_q[scan]  <= HALT_AXI;
        end
      end
    end
  end

  // Error detail: endpoint, IN ring, access, ring index
  localparam [1:0] ACCESS_DATA = 2'd0;
  localparam [1:0] ACCESS_FETCH = 2'd1;
  localparam [1:0] ACCESS_WRITE_BACK = 2'd2;

  function automatic [31:0] error_detail;
    input [4:0] ring_id;
    input [1:0] access;
    input [15:0] index;
    begin
      error_detail = {index, 6'd0, access, ~ring_id[4], 3'd0, ring_id[3:0]};
    end
  endfunction

  wire axi_data_error = wb_take & (wb_code == CODE_AXI_ERROR);
  wire axi_wb_error = resp_valid & resp_err;
  wire [2:0] axi_error_count = {2'd0, axi_data_error} + {2'd0, chan_fetch_error[0]} +
      {2'd0, chan_fetch_error[1]} + {2'd0, axi_wb_error};

  reg [31:0] axi_detail;
  always @(*) begin
    if (axi_data_error) axi_detail = error_detail(wb_ring, ACCESS_DATA, dequeue_q[wb_ring]);
    else if (chan_fetch_error[0])
      axi_detail = error_detail({1'b0, chan_ep[0]}, ACCESS_FETCH, 16'd0);
    else if (chan_fetch_error[1])
      axi_detail = error_detail({1'b1, chan_ep[1]}, ACCESS_FETCH, 16'd0);
    else axi_detail = error_detail(resp_ring, ACCESS_WRITE_BACK, consumer_q[resp_ring]);
  end

  // Completion and error pulses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_ep_in_done <= {(IN_EPS + 1) {1'b0}};
      dma_ep_out_done <= {(OUT_EPS + 1) {1'b0}};
      dma_err_axi <= 3'd0;
      dma_err_axi_detail <= 32'd0;
      dma_err_desc <= 1'b0;
      dma_err_desc_detail <= 32'd0;
    end else begin
      dma_ep_in_done  <= {(IN_EPS + 1) {1'b0}};
      dma_ep_out_done <= {(OUT_EPS + 1) {1'b0}};
      if (resp_valid && resp_ioc) begin
        if (resp_ring[4]) dma_ep_out_done <= resp_onehot[OUT_EPS:0];
        else dma_ep_in_done <= resp_onehot[IN_EPS:0];
      end
      dma_err_axi <= axi_error_count;
      dma_err_axi_detail <= axi_detail;
      dma_err_desc <= |chan_desc_error;
      dma_err_desc_detail <= error_detail(wb_ring, ACCESS_DATA, dequeue_q[wb_ring]);
    end
  end

  // Show a halt once the ring has left its channel and every status is in memory.
  // An EP0 SETUP holds it back for its own cycle, because the retire of the
  // descriptors that it aborts holds the halt only from the next cycle on.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halt_shown_q <= {RINGS{1'b0}};
    end else begin
      for (scan = 0; scan < RINGS; scan = scan + 1) begin
        if (!halted_q[scan] || halt_clear[scan]) begin
          halt_shown_q[scan] <= 1'b0;
        end else if (!(chan_active[scan/16] && chan_ep[scan/16] == scan[3:0]) &&
                     dequeue_q[scan] == consumer_q[scan] && !resp_valid &&
                     !park_abort[scan] && !ring_retiring[scan] &&
                     !(ctl_setup_valid && scan[3:0] == 4'd0)) begin
          halt_shown_q[scan] <= 1'b1;
        end
      end
    end
  end

  // Ring left its channel with every status in memory, and ring empty
  generate
    for (ring = 0; ring < RINGS; ring = ring + 1) begin : g_stream_state
      localparam [3:0] RING_EP = ring[3:0];
      assign ring_idle[ring] = !(chan_active[ring/16] && chan_ep[ring/16] == RING_EP) &&
          dequeue_q[ring] == consumer_q[ring] && !resp_valid;
      assign ring_empty[ring] = producer_q[ring] == consumer_q[ring];
    end
  endgenerate

  generate
    for (ring = 0; ring <= IN_EPS; ring = ring + 1) begin : g_in_status
      assign dma_ep_in_consumer[16*ring+:16] = consumer_q[ring];
      assign dma_ep_in_halt[4*ring+:4] = halt_shown_q[ring] ? {cause_q[ring], 1'b1} : 4'd0;
    end
    for (ring = 0; ring <= OUT_EPS; ring = ring + 1) begin : g_out_status
      assign dma_ep_out_consumer[16*ring+:16] = consumer_q[16+ring];
      assign dma_ep_out_halt[4*ring+:4] = halt_shown_q[16+ring] ? {cause_q[16+ring], 1'b1} : 4'd0;
    end
  endgenerate

endmodule
