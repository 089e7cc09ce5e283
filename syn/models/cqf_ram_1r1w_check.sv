// Random two-port traffic against a plain array.
module cqf_ram_1r1w_check #(
    parameter integer DEPTH  = 256,
    parameter integer WIDTH  = 32,
    parameter integer ADDR_W = 8
) (
    input  wire    clk,
    input  wire    run,
    output integer errors,
    output integer compares
);

  localparam integer POOL = 16;

  logic              ram_wr_en;
  logic [ADDR_W-1:0] ram_wr_addr;
  logic [ WIDTH-1:0] ram_wr_data;
  logic              ram_rd_en;
  logic [ADDR_W-1:0] ram_rd_addr;
  wire  [ WIDTH-1:0] ram_rd_data;

  logic [ WIDTH-1:0] model_mem     [0:DEPTH-1];
  logic [ WIDTH-1:0] model_rd_data;
  logic [ADDR_W-1:0] pool          [ 0:POOL-1];

  cqf_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_dut (
      .clk        (clk),
      .ram_wr_en  (ram_wr_en),
      .ram_wr_addr(ram_wr_addr),
      .ram_wr_data(ram_wr_data),
      .ram_rd_en  (ram_rd_en),
      .ram_rd_addr(ram_rd_addr),
      .ram_rd_data(ram_rd_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word[bit_index+:32] = $urandom();
    end
    return word[WIDTH-1:0];
  endfunction

  function automatic logic [ADDR_W-1:0] random_addr();
    if ($urandom_range(3) == 0) begin
      return ADDR_W'($urandom_range(DEPTH - 1));
    end
    return pool[$urandom_range(POOL-1)];
  endfunction

  // Neighbouring addresses share a macro row when words are packed, so the
  // pool holds pairs of adjacent addresses.
  initial begin
    errors   = 0;
    compares = 0;
    for (int index = 0; index < POOL; index += 2) begin
      pool[index]   = ADDR_W'((index * (DEPTH - 2)) / (POOL - 2));
      pool[index+1] = pool[index] + 1'b1;
    end
  end

  // STIMULUS
  always @(negedge clk) begin
    ram_wr_en   <= run && ($urandom_range(1) != 0);
    ram_wr_addr <= random_addr();
    ram_wr_data <= random_word();
    ram_rd_en   <= run && ($urandom_range(2) != 0);
    ram_rd_addr <= ($urandom_range(7) == 0) ? ram_wr_addr : random_addr();
  end

  // REFERENCE
  always @(posedge clk) begin
    if (ram_wr_en) begin
      model_mem[ram_wr_addr] <= ram_wr_data;
    end
    if (ram_rd_en) begin
      model_rd_data <= model_mem[ram_rd_addr];
    end
  end

  // COMPARE
  always @(negedge clk) begin
    if (!$isunknown(model_rd_data)) begin
      compares++;
      if (ram_rd_data !== model_rd_data) begin
        errors++;
        $error("1r1w %0dx%0d: read %h, expected %h", DEPTH, WIDTH, ram_rd_data, model_rd_data);
      end
    end
  end

endmodule
