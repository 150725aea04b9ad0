module bza_stats
  import bza_pkg::*;
  import bza_front_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic    record_valid,
    input status_e record_status,

    input logic [NUM_PORTS-1:0] kv_beat,
    input logic                 idle,
    input logic                 saturation_valid,
    input logic [         31:0] saturations,
    input logic                 abort_taken,

    input logic                     fail_valid,
    input status_e                  fail_status,
    input logic    [DESC_IDX_W-1:0] fail_desc,
    input logic    [    ADDR_W-1:0] fail_addr,
    input logic                     err_clear,

    output logic    [NUM_COUNTERS-1:0][31:0] counters,
    output status_e                          err_code,
    output logic    [  DESC_IDX_W-1:0]       err_desc,
    output logic    [      ADDR_W-1:0]       err_addr
);

  localparam int unsigned BEATS_PER_TOKEN_SHIFT = 2;

  logic [KV_BEAT_COUNT_W-1:0] kv_beats;
  logic [$clog2(NUM_PORTS+1)-1:0] beats_now;
  logic [NUM_COUNTERS-1:0][31:0] count;

  always_comb begin
    beats_now = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      beats_now = beats_now + $bits(beats_now)'(kv_beat[p]);
    end
  end

  // a token is four beats, two of K and two of V
  always_comb begin
    counters = count;
    counters[CNT_KV_TOKENS] = kv_beats[BEATS_PER_TOKEN_SHIFT+:32];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
      kv_beats <= '0;
    end else begin
      if (record_valid) begin
        if (record_status == ST_OK) begin
          count[CNT_JOBS_DONE] <= count[CNT_JOBS_DONE] + 1'b1;
        end else begin
          count[CNT_JOBS_FAILED] <= count[CNT_JOBS_FAILED] + 1'b1;
        end
        if (record_status == ST_READ_ERROR) begin
          count[CNT_READ_ERRORS] <= count[CNT_READ_ERRORS] + 1'b1;
        end
        if (record_status == ST_WRITE_ERROR) begin
          count[CNT_WRITE_ERRORS] <= count[CNT_WRITE_ERRORS] + 1'b1;
        end
      end
      kv_beats <= kv_beats + KV_BEAT_COUNT_W'(beats_now);
      if (!idle) begin
        count[CNT_BUSY_CYCLES] <= count[CNT_BUSY_CYCLES] + 1'b1;
      end
      if (saturation_valid) begin
        count[CNT_SATURATIONS] <= count[CNT_SATURATIONS] + saturations;
      end
      if (abort_taken) begin
        count[CNT_ABORTS] <= count[CNT_ABORTS] + 1'b1;
      end
    end
  end

  // first-error log
  logic logged;
  logic has_addr;

  assign logged = err_code != ST_OK && !err_clear;
  assign has_addr = fail_status inside {ST_TABLE_FAULT, ST_SCALE_FAULT, ST_READ_ERROR,
      ST_WRITE_ERROR};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_code <= ST_OK;
      err_desc <= '0;
      err_addr <= '0;
    end else if (fail_valid && !logged) begin
      err_code <= fail_status;
      err_desc <= fail_desc;
      err_addr <= has_addr ? fail_addr : '0;
    end else if (err_clear) begin
      err_code <= ST_OK;
      err_desc <= '0;
      err_addr <= '0;
    end
  end

endmodule
