// Random check of the RAM wrappers built from macros against plain arrays.
module cqf_ram_map_tb;

  localparam integer CYCLES = 20000;
  localparam integer SP_SHAPES = 5;
  localparam integer TWO_PORT_SHAPES = 11;
  localparam integer MIN_COMPARES = 1000;

  logic clk = 1'b0;
  logic run = 1'b0;

  always #1 clk = ~clk;

  // SHAPES
  // The design's own arrays, and one array of each remaining macro kind.
  integer sp_errors[SP_SHAPES];
  integer sp_compares[SP_SHAPES];
  integer two_port_errors[TWO_PORT_SHAPES];
  integer two_port_compares[TWO_PORT_SHAPES];

  cqf_ram_sp_check #(
      .DEPTH (6144),
      .WIDTH (512),
      .ADDR_W(13)
  ) u_sp_data (
      .clk     (clk),
      .run     (run),
      .errors  (sp_errors[0]),
      .compares(sp_compares[0])
  );

  cqf_ram_sp_check #(
      .DEPTH (256),
      .WIDTH (2880),
      .ADDR_W(8)
  ) u_sp_row (
      .clk     (clk),
      .run     (run),
      .errors  (sp_errors[1]),
      .compares(sp_compares[1])
  );

  cqf_ram_sp_check #(
      .DEPTH (64),
      .WIDTH (100),
      .ADDR_W(6)
  ) u_sp_shallow (
      .clk     (clk),
      .run     (run),
      .errors  (sp_errors[2]),
      .compares(sp_compares[2])
  );

  cqf_ram_sp_check #(
      .DEPTH (3000),
      .WIDTH (20),
      .ADDR_W(12)
  ) u_sp_narrow (
      .clk     (clk),
      .run     (run),
      .errors  (sp_errors[3]),
      .compares(sp_compares[3])
  );

  cqf_ram_sp_check #(
      .DEPTH (1024),
      .WIDTH (305),
      .ADDR_W(10)
  ) u_sp_occupancy (
      .clk     (clk),
      .run     (run),
      .errors  (sp_errors[4]),
      .compares(sp_compares[4])
  );

  cqf_ram_1r1w_check #(
      .DEPTH (6144),
      .WIDTH (13),
      .ADDR_W(13)
  ) u_blk_link (
      .clk     (clk),
      .run     (run),
      .errors  (two_port_errors[0]),
      .compares(two_port_compares[0])
  );

  cqf_ram_1r1w_check #(
      .DEPTH (2048),
      .WIDTH (11),
      .ADDR_W(11)
  ) u_desc_link (
      .clk     (clk),
      .run     (run),
      .errors  (two_port_errors[1]),
      .compares(two_port_compares[1])
  );

  cqf_ram_1r1w_check #(
      .DEPTH (2048),
      .WIDTH (32),
      .ADDR_W(11)
  ) u_counters (
      .clk     (clk),
      .run     (run),
      .errors  (two_port_errors[2]),
      .compares(two_port_compares[2])
  );

  cqf_ram_1r1w_check #(
      .DEPTH (2048),
      .WIDTH (52),
      .ADDR_W(11)
  ) u_credits (
      .clk     (clk),
      .run     (run),
      .errors  (two_port_errors[3]),
      .compares(two_port_compares[3])
  );

  cqf_ram_1r1w_check #(
      .DEPTH (1024),
      .WIDTH (106),
      .ADDR_W(10)
  ) u_contexts (
      .clk     (clk),
      .run     (run),
      .errors  (two_port_errors[4]),
      .compares(two_port_compares[4])
  );

  cqf_ram_1r1w_check #(
      .DEPTH (2048),
      .WIDTH (80),
      .ADDR_W(11)
  ) u_descs (
      .clk     (clk),
      .run     (run),
      .errors  (two_port_errors[5]),
      .compares(two_port_compares[5])
  );

  cqf_ram_1r1w_check #(
      .DEPTH (1024),
      .WIDTH (289),
      .ADDR_W(10)
  ) u_wide_rows (
      .clk     (clk),
      .run     (run),
      .errors  (two_port_errors[6]),
      .compares(two_port_compares[6])
  );

  cqf_ram_1r1w_check #(
      .DEPTH (64),
      .WIDTH (140),
      .ADDR_W(6)
  ) u_release (
      .clk     (clk),
      .run     (run),
      .errors  (two_port_errors[7]),
      .compares(two_port_compares[7])
  );

  cqf_ram_1r1w_check #(
      .DEPTH (128),
      .WIDTH (71),
      .ADDR_W(7)
  ) u_payload (
      .clk     (clk),
      .run     (run),
      .errors  (two_port_errors[8]),
      .compares(two_port_compares[8])
  );

  cqf_ram_1r1w_check #(
      .DEPTH (256),
      .WIDTH (40),
      .ADDR_W(8)
  ) u_sequence (
      .clk     (clk),
      .run     (run),
      .errors  (two_port_errors[9]),
      .compares(two_port_compares[9])
  );

  cqf_ram_1r1w_check #(
      .DEPTH (600),
      .WIDTH (9),
      .ADDR_W(10)
  ) u_odd_depth (
      .clk     (clk),
      .run     (run),
      .errors  (two_port_errors[10]),
      .compares(two_port_compares[10])
  );

  // RUN AND VERDICT
  initial begin
    integer total_errors;
    integer total_compares;
    repeat (2) @(posedge clk);
    run = 1'b1;
    repeat (CYCLES) @(posedge clk);
    run = 1'b0;
    repeat (2) @(posedge clk);

    total_errors   = 0;
    total_compares = 0;
    for (int shape = 0; shape < SP_SHAPES; shape++) begin
      total_errors += sp_errors[shape];
      total_compares += sp_compares[shape];
      if (sp_compares[shape] < MIN_COMPARES) begin
        $error("single-port shape %0d made only %0d compares", shape, sp_compares[shape]);
      end
    end
    for (int shape = 0; shape < TWO_PORT_SHAPES; shape++) begin
      total_errors += two_port_errors[shape];
      total_compares += two_port_compares[shape];
      if (two_port_compares[shape] < MIN_COMPARES) begin
        $error("two-port shape %0d made only %0d compares", shape, two_port_compares[shape]);
      end
    end
    if (total_errors != 0) begin
      $error("%0d read mismatches", total_errors);
    end else begin
      $display("PASS: %0d reads of macro-mapped RAMs match the reference", total_compares);
    end
    $finish;
  end

endmodule
