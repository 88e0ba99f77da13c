// Status writes of parked and retired descriptors

module az_dma_desc_parked #(
    parameter integer OUT_EPS    = 15,
    parameter integer AXI_ADDR_W = 64
) (
    input wire clk,
    input wire rst_n,

    // Ring state. Only the OUT rings, EP0 and the ring geometry are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [32*32-1:0] ring_size_all,
    input wire [64*32-1:0] ring_base_all,
    input wire [16*32-1:0] producer_all,
    input wire [16*32-1:0] dequeue_all,
    input wire [31:0] reg_doorbell_value,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [1:0] ep0_present,
    input wire [15:0] out_abort_ring,
    input wire [OUT_EPS:0] ring_close,
    input wire reg_doorbell_valid,
    input wire [4:0] doorbell_ring,
    input wire ctl_setup_valid,

    // Channels and the OUT engine's parked descriptors
    input wire [1:0] chan_active,
    input wire [7:0] chan_ep,
    input wire out_desc_take,
    input wire out_park,
    input wire out_park_ioc,
    input wire [OUT_EPS:0] out_parked,
    output wire [3:0] out_park_query_ep,
    input wire [23:0] out_park_query_len,
    input wire [15:0] in_abort_ring,
    input wire [15:0] in_halted,
    input wire in_desc_take,
    input wire in_park,
    input wire in_park_ioc,
    input wire [15:0] in_parked,
    input wire [15:0] in_handed_back,
    input wire [15:0] in_rewind,
    input wire [15:0] in_forget,
    output wire [15:0] in_park_busy,
    input wire [23:0] in_park_query_len,
    output wire [15:0] in_parked_done,

    // Status write, after the channels' own completions
    input wire wb_busy,
    input wire wb_req_ready,
    output wire parked_valid,
    output wire parked_take,
    output reg [15:0] park_abort_q,
    output reg [15:0] park_close_q,
    output reg [15:0] in_park_abort_q,
    output reg [3:0] parked_code_q,
    output reg [4:0] parked_ring_q,
    output reg [23:0] parked_len_q,
    output reg [15:0] parked_next_q,
    output reg parked_ioc_q,
    output reg [AXI_ADDR_W-1:0] parked_addr_q,
    output wire [1:0] retiring
);

  localparam [3:0] CODE_ABORTED = 4'd3;
  localparam [3:0] CODE_UNLOADED = 4'd8;

  // Steps of the completion of a parked descriptor
  localparam [2:0] PARKED_IDLE = 3'd0;
  localparam [2:0] PARKED_SLOT = 3'd1;
  localparam [2:0] PARKED_SUM = 3'd2;
  localparam [2:0] PARKED_ADDR = 3'd3;
  localparam [2:0] PARKED_WRITE = 3'd4;

  integer scan;

  // Two kinds of descriptor get their status here, one at a time and after the
  // channels' own completions. An abort of an OUT ring whose descriptor is
  // parked in the engine, or an abort or halt of an IN ring whose descriptor was
  // handed back between packets, completes that descriptor with the aborted code
  // and the bytes it has moved, and the unload of a stream ring does the same
  // with the unloaded code. A new SETUP completes every EP0 descriptor that
  // was queued before it with the aborted code and length 0, once the channel
  // has finished the ones in progress, and the EP0 rings go on running.
  reg [15:0] park_ioc_q;
  reg [15:0] in_park_ioc_q;
  reg [1:0] retire_q;
  reg [15:0] retire_target_q[0:1];
  reg [2:0] parked_state_q;
  reg parked_kind_q;
  reg [15:0] parked_slot_q;
  reg [59:0] parked_base_q;
  reg [16:0] parked_low_q;

  wire [15:0] out_parked_all = {{(15 - OUT_EPS) {1'b0}}, out_parked};
  wire [15:0] out_close_all = {{(15 - OUT_EPS) {1'b0}}, ring_close};
  // A descriptor that the engine takes back in the cycle of the abort completes there
  wire [15:0] out_taking = out_desc_take ? (16'd1 << chan_ep[7:4]) : 16'd0;
  wire [15:0] in_taking = in_desc_take ? (16'd1 << chan_ep[3:0]) : 16'd0;
  // The restart unit shows a hand-back a cycle late, so an abort in the hand-back cycle is
  // taken from the hand-back itself
  wire [15:0] in_parking = in_park ? (16'd1 << chan_ep[3:0]) : 16'd0;
  wire [15:0] out_parking = out_park ? (16'd1 << chan_ep[7:4]) : 16'd0;

  // A handed-back IN descriptor is written once the restart unit shows it, which for a stream
  // ring waits for the ring's held completions. A rewind request holds the write back, and
  // its forget drops the descriptor like one in progress.
  wire [15:0] in_park_ready = in_park_abort_q & in_parked & ~in_rewind;

  // Handed-back status write in flight, which a rewind waits for
  wire in_park_writing = parked_state_q != PARKED_IDLE && !parked_kind_q && !parked_ring_q[4];
  assign in_park_busy = in_park_writing ? 16'd1 << parked_ring_q[3:0] : 16'd0;

  // Lowest ring with a parked descriptor to complete, OUT rings first
  reg [3:0] parked_pick;
  reg [3:0] in_pick;
  always @(*) begin
    parked_pick = 4'd0;
    in_pick = 4'd0;
    for (scan = 15; scan >= 0; scan = scan - 1) begin
      if (park_abort_q[scan]) parked_pick = scan[3:0];
      if (in_park_ready[scan]) in_pick = scan[3:0];
    end
  end

  // An EP0 ring is retired once its channel has let it go and its parked descriptor is done
  wire [1:0] ep0_active = {
    chan_active[1] && chan_ep[7:4] == 4'd0, chan_active[0] && chan_ep[3:0] == 4'd0
  };
  wire [1:0] retire_ready = retire_q & ~ep0_active & {~park_abort_q[0], 1'b1};
  wire retire_pick = ~retire_ready[0];
  wire [4:0] retire_ring = {retire_pick, 4'd0};
  wire retire_done = dequeue_all[16*retire_ring+:16] == retire_target_q[retire_pick];

  assign retiring = retire_q;

  // Take the doorbell of the SETUP cycle into the target, since its tag was checked before
  wire [15:0] ep0_in_target = (reg_doorbell_valid && doorbell_ring == 5'd0) ?
      reg_doorbell_value[15:0] : producer_all[15:0];
  wire [15:0] ep0_out_target = (reg_doorbell_valid && doorbell_ring == 5'd16) ?
      reg_doorbell_value[15:0] : producer_all[16*16+:16];

  wire [4:0] parked_log2 = ring_size_all[32*parked_ring_q+:5];
  wire [15:0] parked_mask = (parked_log2 >= 5'd16) ? 16'hFFFF : ((16'd1 << parked_log2) - 16'd1);
  // Ring bases are 16-byte aligned
  /* verilator lint_off UNUSEDSIGNAL */
  wire [63:0] parked_base = ring_base_all[64*parked_ring_q+:64];
  /* verilator lint_on UNUSEDSIGNAL */
  assign parked_valid = (parked_state_q == PARKED_WRITE);
  assign parked_take  = parked_valid & ~wb_busy & wb_req_ready;
  // A descriptor that the unload finds with no byte written is left to be fetched again
  wire parked_skip = parked_state_q == PARKED_SLOT && !parked_kind_q && parked_ring_q[4] &&
      park_close_q[parked_ring_q[3:0]] && out_park_query_len == 24'd0;
  wire [15:0] parked_done = ((parked_take && !parked_kind_q && parked_ring_q[4]) || parked_skip) ?
      (16'd1 << parked_ring_q[3:0]) : 16'd0;
  assign in_parked_done = (parked_take && !parked_kind_q && !parked_ring_q[4]) ?
      (16'd1 << parked_ring_q[3:0]) : 16'd0;
  wire parked_ends_retire = parked_take & parked_kind_q & (parked_next_q ==
      retire_target_q[parked_ring_q[4]]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_ioc_q <= 16'd0;
      park_abort_q <= 16'd0;
      park_close_q <= 16'd0;
      in_park_abort_q <= 16'd0;
      in_park_ioc_q <= 16'd0;
      parked_code_q <= CODE_ABORTED;
      retire_q <= 2'b00;
      retire_target_q[0] <= 16'd0;
      retire_target_q[1] <= 16'd0;
      parked_state_q <= PARKED_IDLE;
      parked_ring_q <= 5'd0;
      parked_kind_q <= 1'b0;
      parked_slot_q <= 16'd0;
      parked_base_q <= 60'd0;
      parked_low_q <= 17'd0;
      parked_len_q <= 24'd0;
      parked_next_q <= 16'd0;
      parked_ioc_q <= 1'b0;
      parked_addr_q <= {AXI_ADDR_W{1'b0}};
    end else begin
      if (out_park) park_ioc_q[chan_ep[7:4]] <= out_park_ioc;
      park_abort_q <= (park_abort_q | (((out_abort_ring & (out_parked_all | out_parking)) |
          (out_close_all & out_parked_all)) & ~out_taking)) & ~parked_done;
      park_close_q <= (park_close_q | (out_close_all & out_parked_all & ~out_taking)) &
          ~out_abort_ring & ~parked_done;
      if (in_park) in_park_ioc_q[chan_ep[3:0]] <= in_park_ioc;
      in_park_abort_q <= (in_park_abort_q | (((in_abort_ring & (in_handed_back | in_parking)) |
          (in_halted & in_handed_back)) & ~in_taking)) & ~in_parked_done & ~in_forget;

      // Note the EP0 descriptors that a new SETUP leaves behind
      if (ctl_setup_valid) begin
        retire_q <= ep0_present;
        retire_target_q[0] <= ep0_in_target;
        retire_target_q[1] <= ep0_out_target;
      end else begin
        if (parked_state_q == PARKED_IDLE && park_abort_q == 16'd0 && in_park_abort_q == 16'd0 &&
            retire_ready != 2'b00 &&
            retire_done) begin
          retire_q[retire_pick] <= 1'b0;
        end
        if (parked_ends_retire) retire_q[parked_ring_q[4]] <= 1'b0;
      end

      // Find the descriptor's status word from the ring base and its index
      case (parked_state_q)
        PARKED_IDLE: begin
          if (park_abort_q != 16'd0) begin
            parked_ring_q  <= {1'b1, parked_pick};
            parked_kind_q  <= 1'b0;
            parked_state_q <= PARKED_SLOT;
          end else if (in_park_ready != 16'd0) begin
            parked_ring_q  <= {1'b0, in_pick};
            parked_kind_q  <= 1'b0;
            parked_state_q <= PARKED_SLOT;
          end else if (retire_ready != 2'b00 && !retire_done && !ctl_setup_valid) begin
            parked_ring_q  <= retire_ring;
            parked_kind_q  <= 1'b1;
            parked_state_q <= PARKED_SLOT;
          end
        end
        PARKED_SLOT: begin
          parked_slot_q <= dequeue_all[16*parked_ring_q+:16] & parked_mask;
          parked_next_q <= dequeue_all[16*parked_ring_q+:16] + 16'd1;
          parked_base_q <= parked_base[63:4];
          parked_len_q <= parked_kind_q ? 24'd0 :
              (parked_ring_q[4] ? out_park_query_len : in_park_query_len);
          parked_ioc_q <= !parked_kind_q && (parked_ring_q[4] ? park_ioc_q[parked_ring_q[3:0]] :
              in_park_ioc_q[parked_ring_q[3:0]]);
          parked_code_q  <= (!parked_kind_q && parked_ring_q[4] && park_close_q[parked_ring_q[3:0]]) ?
              CODE_UNLOADED : CODE_ABORTED;
          parked_state_q <= parked_skip ? PARKED_IDLE : PARKED_SUM;
        end
        PARKED_SUM: begin
          parked_low_q   <= {1'b0, parked_base_q[15:0]} + {1'b0, parked_slot_q};
          parked_state_q <= PARKED_ADDR;
        end
        PARKED_ADDR: begin
          parked_addr_q <= {
            parked_low_q[16] ? parked_base_q[59:16] + 44'd1 : parked_base_q[59:16],
            parked_low_q[15:0],
            4'b1000
          };
          parked_state_q <= PARKED_WRITE;
        end
        PARKED_WRITE: begin
          if (parked_take) parked_state_q <= PARKED_IDLE;
        end
        default: parked_state_q <= PARKED_IDLE;
      endcase
    end
  end

  assign out_park_query_ep = parked_ring_q[3:0];

endmodule
