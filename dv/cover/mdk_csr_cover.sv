module mdk_csr_cover (
    clk,
    rst_n,
    csr_tbl_req,
    csr_tbl_we,
    csr_tbl_sel,
    rbuf_err_valid,
    rbuf_err_src,
    prs_err_valid,
    prs_err_src,
    adp_err_valid,
    adp_err_src,
    bcm_err_valid,
    bcm_err_src,
    pair_err_valid,
    pair_err_src,
    act_err_valid,
    act_err_src,
    ctx_err_valid,
    ctx_err_src,
    cnt_err_valid,
    cnt_err_src,
    axw_err_valid,
    axw_err_src,
    rng_err_valid,
    rng_err_src
);
  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_iface.vh"
  `include "mdk_ring.vh"
  `include "mdk_table.vh"

  input wire clk;
  input wire rst_n;
  input wire csr_tbl_req;
  input wire csr_tbl_we;
  input wire [MDK_TBL_SEL_W-1:0] csr_tbl_sel;
  input wire rbuf_err_valid;
  input wire [MDK_ERR_SRC_W-1:0] rbuf_err_src;
  input wire prs_err_valid;
  input wire [MDK_ERR_SRC_W-1:0] prs_err_src;
  input wire adp_err_valid;
  input wire [MDK_ERR_SRC_W-1:0] adp_err_src;
  input wire bcm_err_valid;
  input wire [MDK_ERR_SRC_W-1:0] bcm_err_src;
  input wire pair_err_valid;
  input wire [MDK_ERR_SRC_W-1:0] pair_err_src;
  input wire act_err_valid;
  input wire [MDK_ERR_SRC_W-1:0] act_err_src;
  input wire ctx_err_valid;
  input wire [MDK_ERR_SRC_W-1:0] ctx_err_src;
  input wire cnt_err_valid;
  input wire [MDK_ERR_SRC_W-1:0] cnt_err_src;
  input wire axw_err_valid;
  input wire [MDK_ERR_SRC_W-1:0] axw_err_src;
  input wire rng_err_valid;
  input wire [MDK_ERR_SRC_W-1:0] rng_err_src;

  function automatic logic reported(input logic [MDK_ERR_SRC_W-1:0] source);
    reported = (rbuf_err_valid && rbuf_err_src == source) ||
        (prs_err_valid && prs_err_src == source) ||
        (adp_err_valid && adp_err_src == source) ||
        (bcm_err_valid && bcm_err_src == source) ||
        (pair_err_valid && pair_err_src == source) ||
        (act_err_valid && act_err_src == source) ||
        (ctx_err_valid && ctx_err_src == source) ||
        (cnt_err_valid && cnt_err_src == source) ||
        (axw_err_valid && axw_err_src == source) ||
        (rng_err_valid && rng_err_src == source);
  endfunction

  // error log sources
  c_source_record_store : cover property (@(posedge clk) disable iff (!rst_n)
      reported(MDK_ERR_SRC_W'(1)));
  c_source_index_bytes : cover property (@(posedge clk) disable iff (!rst_n)
      reported(MDK_ERR_SRC_W'(2)));
  c_source_template_bytes : cover property (@(posedge clk) disable iff (!rst_n)
      reported(MDK_ERR_SRC_W'(3)));
  c_source_barcode_bucket : cover property (@(posedge clk) disable iff (!rst_n)
      reported(MDK_ERR_SRC_W'(4)));
  c_source_pair_bucket : cover property (@(posedge clk) disable iff (!rst_n)
      reported(MDK_ERR_SRC_W'(5)));
  c_source_rewrite_output : cover property (@(posedge clk) disable iff (!rst_n)
      reported(MDK_ERR_SRC_W'(6)));
  c_source_context_entry : cover property (@(posedge clk) disable iff (!rst_n)
      reported(MDK_ERR_SRC_W'(7)));
  c_source_counter_row : cover property (@(posedge clk) disable iff (!rst_n)
      reported(MDK_ERR_SRC_W'(8)));
  c_source_write_buffer : cover property (@(posedge clk) disable iff (!rst_n)
      reported(MDK_ERR_SRC_W'(9)));
  c_source_burst_tracker : cover property (@(posedge clk) disable iff (!rst_n)
      reported(MDK_ERR_SRC_W'(10)));
  c_source_prefetch_fifo : cover property (@(posedge clk) disable iff (!rst_n)
      reported(MDK_ERR_SRC_W'(11)));
  c_source_free_ring_entry : cover property (@(posedge clk) disable iff (!rst_n)
      reported(MDK_ERR_SRC_W'(12)));
  c_source_write_response : cover property (@(posedge clk) disable iff (!rst_n)
      reported(MDK_ERR_SRC_W'(13)));
  c_source_read_response : cover property (@(posedge clk) disable iff (!rst_n)
      reported(MDK_ERR_SRC_W'(14)));
  c_source_space_saving : cover property (@(posedge clk) disable iff (!rst_n)
      reported(MDK_ERR_SRC_W'(15)));
  c_source_ring_entry_store : cover property (@(posedge clk) disable iff (!rst_n)
      reported(MDK_ERR_SRC_W'(16)));
  c_source_rewrite_key_queue : cover property (@(posedge clk) disable iff (!rst_n)
      reported(MDK_ERR_SRC_W'(17)));
  c_source_manager_write_queue : cover property (@(posedge clk) disable iff (!rst_n)
      reported(MDK_ERR_SRC_W'(18)));
  c_source_burst_error_flags : cover property (@(posedge clk) disable iff (!rst_n)
      reported(MDK_ERR_SRC_W'(19)));
  c_source_ring_write_queue : cover property (@(posedge clk) disable iff (!rst_n)
      reported(MDK_ERR_SRC_W'(20)));

  // table windows
  c_read_bc1a : cover property (@(posedge clk) disable iff (!rst_n)
      csr_tbl_req && !csr_tbl_we && csr_tbl_sel == MDK_TBL_SEL_W'(0));
  c_read_bc1b : cover property (@(posedge clk) disable iff (!rst_n)
      csr_tbl_req && !csr_tbl_we && csr_tbl_sel == MDK_TBL_SEL_W'(1));
  c_read_bc2a : cover property (@(posedge clk) disable iff (!rst_n)
      csr_tbl_req && !csr_tbl_we && csr_tbl_sel == MDK_TBL_SEL_W'(2));
  c_read_bc2b : cover property (@(posedge clk) disable iff (!rst_n)
      csr_tbl_req && !csr_tbl_we && csr_tbl_sel == MDK_TBL_SEL_W'(3));
  c_read_pair : cover property (@(posedge clk) disable iff (!rst_n)
      csr_tbl_req && !csr_tbl_we && csr_tbl_sel == MDK_TBL_SEL_W'(4));
  c_read_space_saving : cover property (@(posedge clk) disable iff (!rst_n)
      csr_tbl_req && !csr_tbl_we && csr_tbl_sel == MDK_TBL_SEL_W'(5));
  c_write_bc1a : cover property (@(posedge clk) disable iff (!rst_n)
      csr_tbl_req && csr_tbl_we && csr_tbl_sel == MDK_TBL_SEL_W'(0));
  c_write_bc1b : cover property (@(posedge clk) disable iff (!rst_n)
      csr_tbl_req && csr_tbl_we && csr_tbl_sel == MDK_TBL_SEL_W'(1));
  c_write_bc2a : cover property (@(posedge clk) disable iff (!rst_n)
      csr_tbl_req && csr_tbl_we && csr_tbl_sel == MDK_TBL_SEL_W'(2));
  c_write_bc2b : cover property (@(posedge clk) disable iff (!rst_n)
      csr_tbl_req && csr_tbl_we && csr_tbl_sel == MDK_TBL_SEL_W'(3));
  c_write_pair : cover property (@(posedge clk) disable iff (!rst_n)
      csr_tbl_req && csr_tbl_we && csr_tbl_sel == MDK_TBL_SEL_W'(4));
endmodule
