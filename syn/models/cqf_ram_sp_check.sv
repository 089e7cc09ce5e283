// Random single-port traffic against a plain array.
module cqf_ram_sp_check #(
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

  logic              ram_en;
  logic              ram_we;
  logic [ADDR_W-1:0] ram_addr;
  logic [ WIDTH-1:0] ram_wdata;
  wire  [ WIDTH-1:0] ram_rdata;

  logic [ WIDTH-1:0] model_mem   [0:DEPTH-1];
  logic [ WIDTH-1:0] model_rdata;
  logic [ADDR_W-1:0] pool        [ 0:POOL-1];

  cqf_ram_sp #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_dut (
      .clk      (clk),
      .ram_en   (ram_en),
      .ram_we   (ram_we),
      .ram_addr (ram_addr),
      .ram_wdata(ram_wdata),
      .ram_rdata(ram_rdata)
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

  // Addresses come mostly from a small pool so that reads hit earlier writes,
  // and the pool spans every bank including the last one.
  initial begin
    errors   = 0;
    compares = 0;
    for (int index = 0; index < POOL; index++) begin
      pool[index] = ADDR_W'((index * (DEPTH - 1)) / (POOL - 1));
    end
  end

  // STIMULUS
  always @(negedge clk) begin
    ram_en <= run && ($urandom_range(3) != 0);
    ram_we <= 1'($urandom_range(1));
    ram_addr <= random_addr();
    ram_wdata <= random_word();
  end

  // REFERENCE
  always @(posedge clk) begin
    if (ram_en) begin
      if (ram_we) begin
        model_mem[ram_addr] <= ram_wdata;
      end else begin
        model_rdata <= model_mem[ram_addr];
      end
    end
  end

  // COMPARE
  always @(negedge clk) begin
    if (!$isunknown(model_rdata)) begin
      compares++;
      if (ram_rdata !== model_rdata) begin
        errors++;
        $error("sp %0dx%0d: read %h, expected %h", DEPTH, WIDTH, ram_rdata, model_rdata);
      end
    end
  end

endmodule
