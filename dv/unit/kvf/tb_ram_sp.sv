// Random write and read-back of the RAM wrapper in flop and macro builds.
module tb_ram_sp_one #(
    parameter DEPTH = 64,
    parameter WIDTH = 256,
    parameter OPS   = 4000
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   errors
);

  localparam ADDR_W = $clog2(DEPTH);

  logic              ce;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;
  logic [ WIDTH-1:0] shadow [DEPTH];
  bit                written[DEPTH];

  hh_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) word[i+:32] = $urandom;
    return word;
  endfunction

  initial begin
    logic             expect_valid;
    logic [WIDTH-1:0] expected;
    done = 0;
    errors = 0;
    ce = 0;
    we = 0;
    addr = '0;
    wdata = '0;
    expect_valid = 0;
    wait (start);
    for (int n = 0; n < OPS; n++) begin
      logic check_now;
      @(negedge clk);
      check_now = expect_valid;
      expect_valid = 0;
      ce = ($urandom_range(0, 3) != 0);
      we = $urandom_range(0, 1);
      addr = $urandom_range(0, DEPTH - 1);
      wdata = random_word();

      // Check after the new address is driven, so that the read mux must use the old one.
      #0.1;
      if (check_now && rdata !== expected) begin
        errors++;
        $error("ram %0dx%0d: read data mismatch", DEPTH, WIDTH);
      end
      if (ce && we) begin
        shadow[addr]  = wdata;
        written[addr] = 1;
      end else if (ce && written[addr]) begin
        expected = shadow[addr];
        expect_valid = 1;
      end
    end
    @(negedge clk);
    ce   = 0;
    done = 1;
  end

endmodule

module tb;

  logic clk = 0;
  logic start = 0;
  logic [3:0] done;
  int errors[4];

  always #1.5 clk = !clk;

  tb_ram_sp_one #(
      .DEPTH(16),
      .WIDTH(64)
  ) u_flops (
      .clk   (clk),
      .start (start),
      .done  (done[0]),
      .errors(errors[0])
  );
  tb_ram_sp_one #(
      .DEPTH(64),
      .WIDTH(1024)
  ) u_wide (
      .clk   (clk),
      .start (start),
      .done  (done[1]),
      .errors(errors[1])
  );
  tb_ram_sp_one #(
      .DEPTH(256),
      .WIDTH(256)
  ) u_deep (
      .clk   (clk),
      .start (start),
      .done  (done[2]),
      .errors(errors[2])
  );
  tb_ram_sp_one #(
      .DEPTH(100),
      .WIDTH(300)
  ) u_odd (
      .clk   (clk),
      .start (start),
      .done  (done[3]),
      .errors(errors[3])
  );

  initial begin
    repeat (3) @(posedge clk);
    start = 1;
    wait (&done);
    if (errors.sum() != 0) $error("hh_ram_sp: %0d mismatches", errors.sum());
    else $display("hh_ram_sp: PASS");
    $finish;
  end

endmodule
