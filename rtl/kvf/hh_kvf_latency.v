// Read latency sampler for one burst at a time.
module hh_kvf_latency #(
    parameter ID_W        = 5,
    parameter SLOW_CYCLES = 128
) (
    input clk,
    input rst_n,
    input ar_take,
    input [ID_W-1:0] ar_id,
    input r_take,
    input [ID_W-1:0] r_id,
    output slow
);

  localparam AGE_W = 8;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};

  reg sample_q;
  reg [ID_W-1:0] sample_id_q;
  reg [AGE_W-1:0] age_q;
  reg slow_q;

  wire sample_done = sample_q && r_take && (r_id == sample_id_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_q    <= 1'b0;
      sample_id_q <= {ID_W{1'b0}};
      age_q       <= {AGE_W{1'b0}};
      slow_q      <= 1'b0;
    end else if (!sample_q) begin
      if (ar_take) begin
        sample_q    <= 1'b1;
        sample_id_q <= ar_id;
        age_q       <= {AGE_W{1'b0}};
      end
    end else if (sample_done) begin
      sample_q <= 1'b0;
      slow_q   <= (age_q >= SLOW_CYCLES);
    end else if (age_q != AGE_MAX) begin
      age_q <= age_q + 1'b1;
    end
  end

  assign slow = slow_q;

endmodule
