// Capture packer: joins compressed PRBs into runs in the staging RAM and closes each run.
module cqf_ulp_cap_pack (
    input  wire         clk,
    input  wire         rst_n,
    // PRB records and compressed PRBs
    input  wire         side_valid,
    output wire         side_ready,
    input  wire [ 46:0] side_data,
    input  wire         comp_out_valid,
    output wire         comp_out_ready,
    input  wire [391:0] comp_out_data,
    input  wire [  5:0] comp_out_bytes,
    // staging RAM writes and the writer's read position
    output wire         stage_wr_en,
    output wire [  9:0] stage_wr_addr,
    output wire [127:0] stage_wr_data,
    input  wire [ 10:0] stage_rd_ptr,
    // closed runs and packet ends to the writer
    output wire         run_valid,
    input  wire         run_ready,
    output wire [ 69:0] run_data
);

  `include "cqf_defs.vh"
  `include "cqf_ulp.vh"

  localparam [ULP_STAGE_AW:0] STAGE_FULL = ULP_STAGE_WORDS[ULP_STAGE_AW:0];

  // HEAD ITEM
  wire sd_prb = side_data[ULP_SD_PRB];
  wire sd_discard = side_data[ULP_SD_DISCARD];
  wire sd_run_first = side_data[ULP_SD_RUN_FIRST];
  wire sd_end = side_data[ULP_SD_PKT_END];
  wire sd_drop = side_data[ULP_SD_DROP];
  wire sd_order = side_data[ULP_SD_ORDER];
  wire [8:0] sd_start = side_data[ULP_SD_START_LO+:CQF_PRB_W];
  wire [7:0] sd_comp = side_data[ULP_SD_COMP_LO+:CQF_COMP_W];
  wire [11:0] sd_remask = side_data[ULP_SD_REMASK_LO+:CQF_REMASK_W];
  wire [11:0] sd_secid = side_data[ULP_SD_SECID_LO+:CQF_SECTION_ID_W];

  reg prb_done_q;  // the head item's PRB is packed, its packet end remains
  reg [1:0] chunk_q;
  reg [127:0] acc_q;  // bytes not yet written, first byte highest
  reg [3:0] fill_q;
  reg run_open_q;
  reg [13:0] run_bytes_q;
  reg [8:0] run_num_q;
  reg [8:0] run_start_q;
  reg [7:0] run_comp_q;
  reg [11:0] run_remask_q;
  reg [11:0] run_secid_q;
  reg [ULP_STAGE_AW:0] wr_ptr_q;

  wire [ULP_STAGE_AW:0] used = wr_ptr_q - stage_rd_ptr;
  wire space = (used != STAGE_FULL);

  // STEP OF THE HEAD ITEM
  wire at_prb = side_valid && sd_prb && !prb_done_q;
  wire at_end = side_valid && (!sd_prb || prb_done_q);
  wire want_close = run_open_q && ((at_prb && sd_run_first && (chunk_q == 2'd0)) || at_end);
  wire do_close = want_close && run_ready && ((fill_q == 4'd0) || space);
  wire do_drop_prb = !want_close && at_prb && sd_discard && comp_out_valid;
  wire do_chunk = !want_close && at_prb && !sd_discard && comp_out_valid && space;
  wire do_end = !run_open_q && at_end && run_ready;

  // CHUNK OF SIXTEEN BYTES
  wire [5:0] chunk_base = {chunk_q, 4'd0};
  wire [5:0] chunk_left = comp_out_bytes - chunk_base;
  wire [4:0] chunk_len = (chunk_left > 6'd16) ? 5'd16 : chunk_left[4:0];
  wire chunk_last = (chunk_left <= 6'd16);
  reg [127:0] chunk;

  always @(*) begin
    case (chunk_q)
      2'd0: chunk = comp_out_data[391:264];
      2'd1: chunk = comp_out_data[263:136];
      2'd2: chunk = comp_out_data[135:8];
      default: chunk = {comp_out_data[7:0], 120'd0};
    endcase
  end

  wire [255:0] merged = {acc_q, 128'd0} | ({chunk, 128'd0} >> {fill_q, 3'd0});
  wire [4:0] total = {1'b0, fill_q} + chunk_len;
  wire word_full = total[4];

  assign comp_out_ready = (do_chunk && chunk_last) || do_drop_prb;
  assign side_ready = do_end || (do_chunk && chunk_last && !sd_end);

  // STAGING WRITES
  assign stage_wr_en = (do_chunk && word_full) || (do_close && (fill_q != 4'd0));
  assign stage_wr_addr = wr_ptr_q[ULP_STAGE_AW-1:0];
  assign stage_wr_data = do_close ? acc_q : merged[255:128];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_done_q   <= 1'b0;
      chunk_q      <= 2'd0;
      acc_q        <= 128'd0;
      fill_q       <= 4'd0;
      run_open_q   <= 1'b0;
      run_bytes_q  <= 14'd0;
      run_num_q    <= 9'd0;
      run_start_q  <= 9'd0;
      run_comp_q   <= 8'd0;
      run_remask_q <= 12'd0;
      run_secid_q  <= 12'd0;
      wr_ptr_q     <= {(ULP_STAGE_AW + 1) {1'b0}};
    end else begin
      if (stage_wr_en) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end

      if (do_close) begin
        run_open_q <= 1'b0;
        acc_q      <= 128'd0;
        fill_q     <= 4'd0;
      end

      if (do_drop_prb) begin
        prb_done_q <= 1'b1;
      end

      if (do_chunk) begin
        acc_q  <= word_full ? merged[127:0] : merged[255:128];
        fill_q <= total[3:0];
        if (chunk_q == 2'd0 && !run_open_q) begin
          run_open_q   <= 1'b1;
          run_bytes_q  <= {9'd0, chunk_len};
          run_num_q    <= 9'd1;
          run_start_q  <= sd_start;
          run_comp_q   <= sd_comp;
          run_remask_q <= sd_remask;
          run_secid_q  <= sd_secid;
        end else begin
          run_bytes_q <= run_bytes_q + {9'd0, chunk_len};
          if (chunk_q == 2'd0) begin
            run_num_q <= run_num_q + 9'd1;
          end
        end
        if (chunk_last) begin
          chunk_q <= 2'd0;
          if (sd_end) begin
            prb_done_q <= 1'b1;
          end
        end else begin
          chunk_q <= chunk_q + 2'd1;
        end
      end

      if (do_end) begin
        prb_done_q <= 1'b0;
      end
    end
  end

  // RUN AND END ITEMS
  wire [52:0] run_desc = {3'b000, run_secid_q, run_remask_q, run_comp_q, run_num_q, run_start_q};

  assign run_valid = do_close || do_end;
  assign run_data  = do_close ? {run_desc, run_bytes_q, 3'b000} : {67'd0, sd_order, sd_drop, 1'b1};

endmodule
