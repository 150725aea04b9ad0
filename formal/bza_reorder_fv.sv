module bza_reorder_fv
  import bza_pkg::*;
  import bza_fetch_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic alloc,
    input logic can_alloc,
    input logic [KV_SLOT_W-1:0] alloc_slot,
    input logic [SLOT_COUNT_W-1:0] used,
    input logic [REORDER_SLOTS-1:0] valid_q
);

  // The solver picks the initial register values, so only the first cycle may
  // rely on one. Reset is asserted there and is free afterwards.
  logic start_q = 1'b1;

  always_ff @(posedge clk) begin
    start_q <= 1'b0;
  end

  m_reset_first :
  assume property (@(posedge clk) !start_q || !rst_n);

  m_alloc_room :
  assume property (@(posedge clk) !rst_n || !alloc || can_alloc);

  // allocated slots are exactly the ring behind the head
  logic [KV_SLOT_W-1:0] ring_tail;
  logic [REORDER_SLOTS-1:0] in_ring;
  logic [SLOT_COUNT_W-1:0] allocated;

  assign ring_tail = alloc_slot - used[KV_SLOT_W-1:0];

  always_comb begin
    allocated = '0;
    for (int s = 0; s < REORDER_SLOTS; s++) begin
      in_ring[s] = {1'b0, KV_SLOT_W'(s) - ring_tail} < used;
      allocated += SLOT_COUNT_W'(valid_q[s]);
    end
  end

  a_count :
  assert property (@(posedge clk) !rst_n || used == allocated);

  a_ring :
  assert property (@(posedge clk) !rst_n || used <= SLOT_COUNT_W'(REORDER_SLOTS) && valid_q == in_ring);

  a_alloc_vacant :
  assert property (@(posedge clk) !rst_n || !can_alloc || !valid_q[alloc_slot]);

endmodule

bind bza_reorder bza_reorder_fv u_fv (
    .clk(clk),
    .rst_n(rst_n),
    .alloc(alloc),
    .can_alloc(can_alloc),
    .alloc_slot(alloc_slot),
    .used(used),
    .valid_q(valid_q)
);
