// Reader side of the buffer: descriptor walk and block reads.
module cqf_buf_rd #(
    parameter integer BLK_W  = 13,
    parameter integer DESC_W = 11
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              rd_open,
    // walk start from the context engine
    input  wire              rd_walk_start,
    input  wire              rd_walk_empty,
    input  wire [DESC_W-1:0] rd_walk_head,
    input  wire [       6:0] rd_walk_count,
    output wire              rd_walk_busy,
    // descriptor stream
    output wire              rd_desc_valid,
    input  wire              rd_desc_ready,
    output wire [      79:0] rd_desc_data,
    output wire              rd_desc_last,
    output wire              rd_desc_empty,
    // descriptor RAMs
    output wire              rd_info_en,
    output wire [DESC_W-1:0] rd_info_addr,
    input  wire [      79:0] rd_info_data,
    output wire              rd_dlink_en,
    output wire [DESC_W-1:0] rd_dlink_addr,
    input  wire [DESC_W-1:0] rd_dlink_data,
    // block requests
    input  wire              rd_blk_req_valid,
    output wire              rd_blk_req_ready,
    input  wire [ BLK_W-1:0] rd_blk_req_addr,
    output wire              rd_blk_valid,
    input  wire              rd_blk_ready,
    output wire [     511:0] rd_blk_data,
    output wire [ BLK_W-1:0] rd_blk_next,
    // data and link RAM reads
    output wire              rd_ram_valid,
    input  wire              rd_ram_grant,
    output wire [ BLK_W-1:0] rd_ram_addr,
    input  wire [     511:0] rd_ram_data,
    output wire              rd_blink_en,
    output wire [ BLK_W-1:0] rd_blink_addr,
    input  wire [ BLK_W-1:0] rd_blink_data
);

  localparam [1:0] WALK_IDLE = 2'd0;
  localparam [1:0] WALK_READ = 2'd1;
  localparam [1:0] WALK_SHOW = 2'd2;
  localparam [1:0] WALK_NONE = 2'd3;  // one beat marked empty

  // DESCRIPTOR WALK
  reg  [       1:0] walk_q;
  reg  [DESC_W-1:0] walk_addr_q;
  reg  [       6:0] walk_left_q;
  reg               walk_fresh_q;

  wire              desc_taken = rd_desc_valid && rd_desc_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q       <= WALK_IDLE;
      walk_addr_q  <= {DESC_W{1'b0}};
      walk_left_q  <= 7'd0;
      walk_fresh_q <= 1'b0;
    end else begin
      walk_fresh_q <= (walk_q == WALK_READ);
      if (walk_fresh_q) begin
        walk_addr_q <= rd_dlink_data;
      end

      case (walk_q)
        WALK_IDLE: begin
          if (rd_walk_start) begin
            walk_q      <= rd_walk_empty ? WALK_NONE : WALK_READ;
            walk_addr_q <= rd_walk_head;
            walk_left_q <= rd_walk_count;
          end
        end
        WALK_READ: walk_q <= WALK_SHOW;
        WALK_SHOW: begin
          if (desc_taken) begin
            walk_left_q <= walk_left_q - 1'b1;
            walk_q      <= (walk_left_q == 7'd1) ? WALK_IDLE : WALK_READ;
          end
        end
        default: begin
          if (desc_taken) begin
            walk_q <= WALK_IDLE;
          end
        end
      endcase
    end
  end

  assign rd_walk_busy  = (walk_q != WALK_IDLE);
  assign rd_info_en    = (walk_q == WALK_READ);
  assign rd_info_addr  = walk_addr_q;
  assign rd_dlink_en   = (walk_q == WALK_READ);
  assign rd_dlink_addr = walk_addr_q;

  assign rd_desc_valid = (walk_q == WALK_SHOW) || (walk_q == WALK_NONE);
  assign rd_desc_empty = (walk_q == WALK_NONE);
  assign rd_desc_last  = (walk_q == WALK_NONE) || (walk_left_q == 7'd1);
  assign rd_desc_data  = (walk_q == WALK_NONE) ? 80'd0 : rd_info_data;

  // BLOCK READS
  reg              req_valid_q;
  reg  [BLK_W-1:0] req_addr_q;
  reg              blk_valid_q;
  reg              blk_fresh_q;
  reg  [BLK_W-1:0] blk_next_q;

  wire             out_free = !blk_valid_q || rd_blk_ready;

  assign rd_ram_valid     = req_valid_q && out_free;
  assign rd_ram_addr      = req_addr_q;
  assign rd_blink_en      = rd_ram_grant;
  assign rd_blink_addr    = req_addr_q;
  assign rd_blk_req_ready = rd_open && (!req_valid_q || rd_ram_grant);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_addr_q  <= {BLK_W{1'b0}};
      blk_valid_q <= 1'b0;
      blk_fresh_q <= 1'b0;
      blk_next_q  <= {BLK_W{1'b0}};
    end else begin
      if (rd_blk_req_valid && rd_blk_req_ready) begin
        req_valid_q <= 1'b1;
        req_addr_q  <= rd_blk_req_addr;
      end else if (rd_ram_grant) begin
        req_valid_q <= 1'b0;
      end

      blk_fresh_q <= rd_ram_grant;
      if (blk_fresh_q) begin
        blk_next_q <= rd_blink_data;
      end

      if (rd_ram_grant) begin
        blk_valid_q <= 1'b1;
      end else if (rd_blk_ready) begin
        blk_valid_q <= 1'b0;
      end
    end
  end

  assign rd_blk_valid = blk_valid_q;
  assign rd_blk_data  = rd_ram_data;
  assign rd_blk_next  = blk_fresh_q ? rd_blink_data : blk_next_q;

endmodule
