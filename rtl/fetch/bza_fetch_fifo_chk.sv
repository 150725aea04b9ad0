module bza_fetch_fifo_chk (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic pop,
    input logic empty,
    input logic full
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push && full |-> pop)
  else $error("fifo push while full");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else $error("fifo pop while empty");

endmodule

bind bza_fetch_fifo bza_fetch_fifo_chk u_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .empty(empty),
    .full (full)
);
