// Two-entry register slice with registered valid, data and ready.
module hh_skid #(
    parameter WIDTH = 8
) (
    input              clk,
    input              rst_n,
    input              in_valid,
    output             in_ready,
    input  [WIDTH-1:0] in_data,
    output             out_valid,
    input              out_ready,
    output [WIDTH-1:0] out_data,
    output             out_taken
);

  reg main_valid_q;
  reg [WIDTH-1:0] main_data_q;
  reg skid_valid_q;
  reg [WIDTH-1:0] skid_data_q;
  reg taken_q;

  wire push = in_valid && !skid_valid_q;
  wire main_free = !main_valid_q || out_ready;

  assign in_ready  = !skid_valid_q;
  assign out_valid = main_valid_q;
  assign out_data  = main_data_q;
  assign out_taken = taken_q;

  // CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
      taken_q      <= 1'b0;
    end else begin
      taken_q <= main_valid_q && out_ready;
      if (main_free) begin
        main_valid_q <= skid_valid_q || push;
        skid_valid_q <= 1'b0;
      end else if (push) begin
        skid_valid_q <= 1'b1;
      end
    end
  end

  // STORAGE
  // Both data registers load whenever they may, because the valid bits guard
  // every read. out_ready thus reaches only the main register's enable.
  always @(posedge clk) begin
    if (main_free) begin
      main_data_q <= skid_valid_q ? skid_data_q : in_data;
    end
    if (!skid_valid_q) begin
      skid_data_q <= in_data;
    end
  end

endmodule
