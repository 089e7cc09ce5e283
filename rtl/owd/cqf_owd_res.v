// Delay results per measurement id and their register side port.
module cqf_owd_res (
    input  wire        clk,
    input  wire        rst_n,
    // sweep after reset
    input  wire        res_init,
    input  wire [ 7:0] res_init_addr,
    // delay update, read then write
    input  wire        res_read,
    input  wire        res_write,
    input  wire [ 7:0] res_id,
    input  wire [31:0] res_delay,
    // register side port
    input  wire        csr_dm_req_valid,
    input  wire        csr_dm_req_clear,
    input  wire [ 9:0] csr_dm_req_index,
    output reg         owd_dm_rsp_valid,
    output reg  [31:0] owd_dm_rsp_data
);

  `include "cqf_owd.vh"

  // RESULTS: last, minimum, maximum, count
  reg                     res_apb;  // the port serves the register side this cycle
  reg                     res_en;
  reg                     res_we;
  reg  [             7:0] res_addr;
  reg  [CQF_DM_RES_W-1:0] res_wdata;
  wire [CQF_DM_RES_W-1:0] res_rdata;
  wire [            31:0] res_last = res_rdata[31:0];
  wire [            31:0] res_min = res_rdata[63:32];
  wire [            31:0] res_max = res_rdata[95:64];
  wire [            31:0] res_count = res_rdata[127:96];

  cqf_ram_sp #(
      .DEPTH (256),
      .WIDTH (CQF_DM_RES_W),
      .ADDR_W(8)
  ) u_results (
      .clk      (clk),
      .ram_en   (res_en),
      .ram_we   (res_we),
      .ram_addr (res_addr),
      .ram_wdata(res_wdata),
      .ram_rdata(res_rdata)
  );

  // REGISTER SIDE PORT
  // A request waits while a result update holds the port, which takes two
  // cycles. During the sweep after reset every result is zero already.
  reg        apb_pend_q;
  reg        apb_clear_q;
  reg  [9:0] apb_index_q;
  reg        apb_read_q;  // results read issued last cycle
  reg  [1:0] apb_word_q;
  wire       res_fsm = res_read || res_write;
  wire       apb_serve = apb_pend_q && !res_fsm;
  wire       init_busy = res_init;

  always @(*) begin
    res_apb   = apb_serve && !init_busy;
    res_en    = 1'b0;
    res_we    = 1'b0;
    res_addr  = res_id;
    res_wdata = {CQF_DM_RES_W{1'b0}};
    if (init_busy) begin
      res_en   = 1'b1;
      res_we   = 1'b1;
      res_addr = res_init_addr;
    end else if (res_apb) begin
      res_en   = 1'b1;
      res_we   = apb_clear_q;
      res_addr = apb_index_q[9:2];
    end else if (res_read) begin
      res_en = 1'b1;
    end else if (res_write) begin
      res_en = 1'b1;
      res_we = 1'b1;
      if (res_count == 32'd0) begin
        res_wdata = {32'd1, res_delay, res_delay, res_delay};
      end else begin
        res_wdata = {
          res_count + 32'd1,
          ($signed(res_delay) > $signed(res_max)) ? res_delay : res_max,
          ($signed(res_delay) < $signed(res_min)) ? res_delay : res_min,
          res_delay
        };
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_pend_q       <= 1'b0;
      apb_clear_q      <= 1'b0;
      apb_index_q      <= 10'd0;
      apb_read_q       <= 1'b0;
      apb_word_q       <= 2'd0;
      owd_dm_rsp_valid <= 1'b0;
      owd_dm_rsp_data  <= 32'd0;
    end else begin
      owd_dm_rsp_valid <= 1'b0;
      apb_read_q       <= 1'b0;
      if (csr_dm_req_valid) begin
        apb_pend_q  <= 1'b1;
        apb_clear_q <= csr_dm_req_clear;
        apb_index_q <= csr_dm_req_index;
      end else if (apb_serve) begin
        apb_pend_q <= 1'b0;
        apb_word_q <= apb_index_q[1:0];
        if (init_busy || apb_clear_q) begin
          owd_dm_rsp_valid <= 1'b1;
          owd_dm_rsp_data  <= 32'd0;
        end else begin
          apb_read_q <= 1'b1;
        end
      end
      if (apb_read_q) begin
        owd_dm_rsp_valid <= 1'b1;
        case (apb_word_q)
          2'd0:    owd_dm_rsp_data <= res_last;
          2'd1:    owd_dm_rsp_data <= res_min;
          2'd2:    owd_dm_rsp_data <= res_max;
          default: owd_dm_rsp_data <= res_count;
        endcase
      end
    end
  end

endmodule
