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
    axw_err_src
);
  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_iface.vh"
  `include "mdk_ring.vh"
  `include "mdk_table.vh"

  localparam integer SOURCES = 15;
  localparam integer TABLES = 6;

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

  function automatic logic reported(input logic [MDK_ERR_SRC_W-1:0] source);
    reported = (rbuf_err_valid && rbuf_err_src == source) ||
        (prs_err_valid && prs_err_src == source) ||
        (adp_err_valid && adp_err_src == source) ||
        (bcm_err_valid && bcm_err_src == source) ||
        (pair_err_valid && pair_err_src == source) ||
        (act_err_valid && act_err_src == source) ||
        (ctx_err_valid && ctx_err_src == source) ||
        (cnt_err_valid && cnt_err_src == source) ||
        (axw_err_valid && axw_err_src == source);
  endfunction

  // error log sources
  for (genvar source = 1; source <= SOURCES; source++) begin : g_source
    c_error_source : cover property (@(posedge clk) disable iff (!rst_n)
        reported(MDK_ERR_SRC_W'(source)));
  end

  // table windows
  for (genvar table_sel = 0; table_sel < TABLES; table_sel++) begin : g_table
    c_window_read : cover property (@(posedge clk) disable iff (!rst_n)
        csr_tbl_req && !csr_tbl_we && csr_tbl_sel == MDK_TBL_SEL_W'(table_sel));
    if (table_sel != MDK_TBL_SPACE_SAVING) begin : g_write
      c_window_write : cover property (@(posedge clk) disable iff (!rst_n)
          csr_tbl_req && csr_tbl_we && csr_tbl_sel == MDK_TBL_SEL_W'(table_sel));
    end
  end
endmodule
