// Kept IN state checker

module az_dma_kept_sva #(
    parameter integer IN_EPS = 15
) (
    input logic clk,
    input logic rst_n,
    input logic [IN_EPS:0] halt_shown,
    input logic [IN_EPS:0] park_valid,
    input logic [15:0] abort_ring,
    input logic [15:0] drop_ring,
    input logic ring_load_valid,
    input logic [4:0] ring_load_id,
    input logic ring_clear_valid,
    input logic [4:0] ring_clear_id,
    input logic [15:0] skip_take,
    input logic [15:0] skip_park,
    input logic in_desc_take,
    input logic [3:0] in_desc_ep,
    input logic [23:0] in_desc_skip
);

  default clocking cb @(posedge clk);
  endclocking

  // Check that a halted IN ring keeps no packet of its endpoint
  for (genvar ep = 0; ep <= IN_EPS; ep++) begin : g_kept
    a_halt_drops_kept :
    assert property (disable iff (!rst_n) halt_shown[ep] |-> !park_valid[ep])
    else $error("IN %0d: packet kept through a halt", ep);
  end

  // Note the IN rings unloaded since their last load
  logic [15:0] unloaded_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unloaded_q <= '0;
    end else begin
      for (int ep = 0; ep < 16; ep++) begin
        if (ring_load_valid && ring_load_id == 5'(ep)) unloaded_q[ep] <= 1'b0;
        else if (ring_clear_valid && ring_clear_id == 5'(ep)) unloaded_q[ep] <= 1'b1;
      end
    end
  end

  // Check that the unload, a disable or a reset of an IN ring forgets the offset of a load that
  // no descriptor took, that an abort alone keeps it, and that no descriptor takes the offset of
  // a stream unloaded
  for (genvar ep = 0; ep < 16; ep++) begin : g_skip
    wire load_here = ring_load_valid && ring_load_id == 5'(ep);
    wire clear_here = ring_clear_valid && ring_clear_id == 5'(ep);
    wire take_here = in_desc_take && in_desc_ep == 4'(ep);
    a_drop_forgets_skip :
    assert property (disable iff (!rst_n)
        (drop_ring[ep] || clear_here) && !load_here && !take_here |=>
        !(skip_take[ep] && !skip_park[ep]))
    else $error("IN %0d: load offset kept through an unload, a disable or a reset", ep);
    a_abort_keeps_skip :
    assert property (disable iff (!rst_n)
        abort_ring[ep] && skip_take[ep] && !skip_park[ep] && !drop_ring[ep] && !clear_here &&
        !load_here && !take_here |=> skip_take[ep])
    else $error("IN %0d: load offset lost at an abort of a loaded stream", ep);
  end
  a_unload_forgets_skip :
  assert property (disable iff (!rst_n)
      in_desc_take && unloaded_q[in_desc_ep] && !skip_park[in_desc_ep] |-> in_desc_skip == 24'd0)
  else $error("IN %0d: descriptor started at the offset of a stream unloaded", in_desc_ep);

endmodule

bind az_dma az_dma_kept_sva #(
    .IN_EPS(IN_EPS)
) u_az_dma_kept_sva (
    .clk(clk),
    .rst_n(rst_n),
    .halt_shown(u_desc.u_index.halt_shown_q[IN_EPS:0]),
    .park_valid(u_in.park_valid_q[IN_EPS:0]),
    .abort_ring(u_desc.abort_ring[15:0]),
    .drop_ring(u_desc.ring_present[15:0] & ({16{u_desc.abort_all}} |
        (u_desc.enabled_q[15:0] & ~u_desc.ring_enabled[15:0]))),
    .ring_load_valid(ring_load_valid),
    .ring_load_id(ring_load_id),
    .ring_clear_valid(ring_clear_valid),
    .ring_clear_id(ring_clear_id),
    .skip_take(u_desc.u_restart.skip_take_q),
    .skip_park(u_desc.u_restart.skip_park_q),
    .in_desc_take(in_desc_take),
    .in_desc_ep(in_desc_ep),
    .in_desc_skip(in_desc_skip)
);
