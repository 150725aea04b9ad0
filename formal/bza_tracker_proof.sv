module bza_tracker_proof
  import bza_pkg::*;
#(
    parameter int unsigned ENTRIES = TRACK_ENTRIES,
    parameter int unsigned READ_CHECKS = NUM_READ_CHECKS
) (
    input logic clk,
    input logic rst_n,
    input logic rsv_valid,
    input logic [JOB_W-1:0] rsv_job,
    input logic [ADDR_W-1:0] rsv_first,
    input logic [ADDR_W-1:0] rsv_last,
    input logic free_valid,
    input logic [TRACK_W-1:0] free_entry,
    input logic release_valid,
    input logic [JOB_W-1:0] release_job,
    input logic [READ_CHECKS-1:0] read_valid,
    input logic [JOB_W-1:0] read_job[READ_CHECKS],
    input logic [ADDR_W-1:0] read_first[READ_CHECKS],
    input logic [ADDR_W-1:0] read_last[READ_CHECKS],
    input logic write_valid,
    input logic [JOB_W-1:0] write_job,
    input logic [ADDR_W-1:0] write_first,
    input logic [ADDR_W-1:0] write_last,
    output logic rsv_ready,
    output logic [TRACK_W-1:0] rsv_entry,
    output logic [READ_CHECKS-1:0] read_hold,
    output logic write_hold
);

  bza_rsv_if rsv ();
  bza_track_if read_check[READ_CHECKS] ();
  bza_track_if write_check ();

  assign rsv.valid = rsv_valid;
  assign rsv.job = rsv_job;
  assign rsv.first = rsv_first;
  assign rsv.last = rsv_last;
  assign rsv.free_valid = free_valid;
  assign rsv.free_entry = free_entry;
  assign rsv.release_valid = release_valid;
  assign rsv.release_job = release_job;
  assign rsv_ready = rsv.ready;
  assign rsv_entry = rsv.entry;

  for (genvar port = 0; port < READ_CHECKS; port++) begin : g_read
    assign read_check[port].valid = read_valid[port];
    assign read_check[port].job = read_job[port];
    assign read_check[port].first = read_first[port];
    assign read_check[port].last = read_last[port];
    assign read_hold[port] = read_check[port].hold;
  end

  assign write_check.valid = write_valid;
  assign write_check.job = write_job;
  assign write_check.first = write_first;
  assign write_check.last = write_last;
  assign write_hold = write_check.hold;

  bza_tracker #(
      .ENTRIES(ENTRIES),
      .READ_CHECKS(READ_CHECKS)
  ) u_tracker (
      .clk(clk),
      .rst_n(rst_n),
      .rsv(rsv),
      .read_check(read_check),
      .write_check(write_check)
  );

  // The solver picks the initial register values, so only the first cycle may
  // rely on one. Reset is asserted there and is free afterwards.
  logic start_q = 1'b1;

  always_ff @(posedge clk) begin
    start_q <= 1'b0;
  end

  m_reset_first :
  assume property (@(posedge clk) !start_q || !rst_n);

endmodule
