module mdk_ctx_sva (
    clk,
    rst_n,
    csr_chunk_size,
    act_cmt_valid,
    ctx_cmt_ready,
    act_cmt_ctx,
    act_cmt_outcome,
    act_cmt_beats,
    act_cmt_row,
    act_cmt_seq,
    ctx_cmd_valid,
    axw_cmd_ready,
    ctx_cmd_kind,
    ctx_cmd_addr,
    ctx_cmd_beats,
    ctx_cmd_row,
    ctx_cmd_ctx,
    ctx_cmd_outcome,
    ctx_cmd_records,
    ctx_cmd_bytes,
    ctx_cmd_flags,
    ctx_evt_valid,
    rng_ctx_evt_ready,
    ctx_evt_entry,
    ctx_err_valid,
    ctx_rec_delivered,
    ctx_rec_dropped,
    ctx_rec_quarantined,
    ctx_sweep_done,
    ctx_flush_busy,
    ctx_idle,
    ctx_phase,
    ctx_hold,
    ctx_valid_s1,
    ctx_valid_s2,
    ctx_valid_s3,
    ctx_valid_s4,
    ctx_valid_s5,
    ctx_valid_s6,
    ctx_decide,
    ctx_write,
    ctx_open,
    ctx_head_valid,
    ctx_head_pop,
    ctx_cmd_push,
    ctx_cmd_full,
    ctx_final_fits,
    ctx_fit_entry,
    ctx_final_quarantine,
    ctx_final_entry_new,
    ctx_entry_new,
    ctx_accept,
    ctx_ram_write,
    ctx_scrub_read,
    ctx_scrub_go,
    ctx_scrub_s2,
    ctx_scrub_s4,
    ctx_scrub_check,
    cnt_ctx_perr,
    cnt_ctx_stall,
    ctx_flush_push_close,
    ctx_flush_return
);

  `include "mdk_build.vh"
  `include "mdk_record.vh"
  `include "mdk_table.vh"
  `include "mdk_ring.vh"
  `include "mdk_regs.vh"
  `include "mdk_iface.vh"

  localparam int ENTRY_W = MDK_CE_W + 1;
  localparam int ENTRY_COPY = MDK_CE_W;

  input wire clk;
  input wire rst_n;
  input wire [MDK_CHUNK_SIZE_W-1:0] csr_chunk_size;
  input wire act_cmt_valid;
  input wire ctx_cmt_ready;
  input wire [MDK_CTX_W-1:0] act_cmt_ctx;
  input wire [7:0] act_cmt_outcome;
  input wire [MDK_BEATS_W-1:0] act_cmt_beats;
  input wire [MDK_WB_ROW_W-1:0] act_cmt_row;
  input wire [MDK_SEQ_W-1:0] act_cmt_seq;
  input wire ctx_cmd_valid;
  input wire axw_cmd_ready;
  input wire [MDK_CMD_KIND_W-1:0] ctx_cmd_kind;
  input wire [MDK_ADDR_W-1:0] ctx_cmd_addr;
  input wire [MDK_BEATS_W-1:0] ctx_cmd_beats;
  input wire [MDK_WB_ROW_W-1:0] ctx_cmd_row;
  input wire [15:0] ctx_cmd_ctx;
  input wire [7:0] ctx_cmd_outcome;
  input wire [MDK_RECS_W-1:0] ctx_cmd_records;
  input wire [MDK_CPL_BYTES_W-1:0] ctx_cmd_bytes;
  input wire [MDK_CPL_FLAG_W-1:0] ctx_cmd_flags;
  input wire ctx_evt_valid;
  input wire rng_ctx_evt_ready;
  input wire [MDK_RING_ENTRY_W-1:0] ctx_evt_entry;
  input wire ctx_err_valid;
  input wire ctx_rec_delivered;
  input wire ctx_rec_dropped;
  input wire ctx_rec_quarantined;
  input wire ctx_sweep_done;
  input wire ctx_flush_busy;
  input wire ctx_idle;
  input wire [1:0] ctx_phase;
  input wire ctx_hold;
  input wire ctx_valid_s1;
  input wire ctx_valid_s2;
  input wire ctx_valid_s3;
  input wire ctx_valid_s4;
  input wire ctx_valid_s5;
  input wire ctx_valid_s6;
  input wire ctx_decide;
  input wire ctx_write;
  input wire ctx_open;
  input wire ctx_head_valid;
  input wire ctx_head_pop;
  input wire ctx_cmd_push;
  input wire ctx_cmd_full;
  input wire ctx_final_fits;
  input wire [ENTRY_W-1:0] ctx_fit_entry;
  input wire ctx_final_quarantine;
  input wire [ENTRY_W-1:0] ctx_final_entry_new;
  input wire [ENTRY_W-1:0] ctx_entry_new;
  input wire ctx_accept;
  input wire ctx_ram_write;
  input wire ctx_scrub_read;
  input wire ctx_scrub_go;
  input wire ctx_scrub_s2;
  input wire ctx_scrub_s4;
  input wire ctx_scrub_check;
  input wire cnt_ctx_perr;
  input wire cnt_ctx_stall;
  input wire ctx_flush_push_close;
  input wire ctx_flush_return;

  function automatic logic [MDK_CE_PAR_W-1:0] entry_parity(input logic [MDK_CE_DATA_W-1:0] data);
    logic [MDK_CE_PAR_W-1:0] parity;
    for (int byte_index = 0; byte_index < MDK_CE_PAR_W; byte_index++) begin
      parity[byte_index] = 1'b1;
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        if (byte_index * 8 + bit_index < MDK_CE_DATA_W) begin
          parity[byte_index] ^= data[byte_index*8+bit_index];
        end
      end
    end
    return parity;
  endfunction

  logic [MDK_CPL_BYTES_W-1:0] chunk_bytes;
  assign chunk_bytes = (csr_chunk_size == 2'd0) ? 17'd4096 : (csr_chunk_size == 2'd1) ? 17'd16384 :
      17'd65536;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // commit request
  a_cmt_stable :
  assert property (act_cmt_valid && !ctx_cmt_ready |=> act_cmt_valid && $stable(
      {act_cmt_ctx, act_cmt_outcome, act_cmt_beats, act_cmt_row, act_cmt_seq}
  ));
  a_cmt_beats :
  assert property (act_cmt_valid |-> act_cmt_beats >= 6'd1 && act_cmt_beats <= 6'd32);
  a_cmt_ctx :
  assert property (act_cmt_valid |-> int'(act_cmt_ctx) < MDK_CTX_COUNT);
  a_ready_after_sweep :
  assert property (!ctx_sweep_done |-> !ctx_cmt_ready);
  a_flush_closed :
  assert property (ctx_flush_busy |-> !ctx_cmt_ready);
  a_accept_phase :
  assert property (ctx_accept |-> ctx_phase == 2'd0);

  // the command select merges its sources without priority
  a_cmd_sources_exclusive :
  assert property ($onehot0({ctx_valid_s3, ctx_valid_s4, ctx_valid_s5, ctx_valid_s6,
                             ctx_flush_push_close || ctx_flush_return}));

  // command handshake
  a_cmd_stable :
  assert property (ctx_cmd_valid && !axw_cmd_ready |=> ctx_cmd_valid && $stable(
      {
        ctx_cmd_kind,
        ctx_cmd_addr,
        ctx_cmd_beats,
        ctx_cmd_row,
        ctx_cmd_ctx,
        ctx_cmd_outcome,
        ctx_cmd_records,
        ctx_cmd_bytes,
        ctx_cmd_flags
      }
  ));
  a_cmd_kind :
  assert property (ctx_cmd_valid |-> ctx_cmd_kind != 2'd3);

  // a write stays inside its chunk
  a_write_in_chunk :
  assert property (ctx_cmd_valid && ctx_cmd_kind == MDK_CMD_WRITE |->
      (17'(ctx_cmd_addr[15:0]) % chunk_bytes) + 17'(ctx_cmd_beats) * 17'd32 <= chunk_bytes);
  a_cpl_size :
  assert property (ctx_cmd_valid && ctx_cmd_kind == MDK_CMD_CPL && ctx_cmd_flags == 8'd0 |->
      ctx_cmd_bytes <= chunk_bytes && ctx_cmd_bytes != 17'd0 && ctx_cmd_records != 10'd0 &&
      (17'(ctx_cmd_addr[15:0]) % chunk_bytes) == 17'd0);
  a_release_quiet :
  assert property (ctx_cmd_valid && ctx_cmd_kind == MDK_CMD_RELEASE |-> ctx_cmd_addr == 48'd0);

  // event handshake
  a_evt_stable :
  assert property (ctx_evt_valid && !rng_ctx_evt_ready |=> ctx_evt_valid && $stable(ctx_evt_entry));

  // schedule
  a_stage_spacing_a :
  assert property ($onehot0({ctx_valid_s1, ctx_valid_s2, ctx_valid_s3, ctx_valid_s4}));
  a_stage_spacing_b :
  assert property ($onehot0({ctx_valid_s3, ctx_valid_s4, ctx_valid_s5, ctx_valid_s6}));
  a_stage_phase :
  assert property (!(ctx_valid_s1 || ctx_valid_s5) || ctx_phase == 2'd1);
  a_stage_phase_2 :
  assert property (!(ctx_valid_s2 || ctx_valid_s6) || ctx_phase == 2'd2);
  a_stage_phase_3 :
  assert property (!ctx_valid_s3 || ctx_phase == 2'd3);
  a_stage_phase_0 :
  assert property (!ctx_valid_s4 || ctx_phase == 2'd0);
  a_hold_busy :
  assert property (ctx_hold |-> ctx_valid_s3 || ctx_valid_s4 || ctx_valid_s5 || ctx_valid_s6);
  a_cmd_push_room :
  assert property (ctx_cmd_push |-> !ctx_cmd_full);
  a_head_pop :
  assert property (ctx_head_pop |-> ctx_head_valid);
  a_open_has_chunk :
  assert property (ctx_decide && ctx_open |-> ctx_head_valid);
  a_idle :
  assert property (ctx_idle |-> !ctx_valid_s1 && !ctx_valid_s2 && !ctx_valid_s3 && !ctx_valid_s6 &&
                   !ctx_cmd_valid);

  // exactly one outcome per record, one cycle after its decision
  a_one_outcome :
  assert property (ctx_decide && !ctx_scrub_s2 |=>
      ctx_rec_delivered + ctx_rec_dropped + ctx_rec_quarantined == 2'd1);
  a_no_outcome :
  assert property (!ctx_decide || ctx_scrub_s2 |=>
      !ctx_rec_delivered && !ctx_rec_dropped && !ctx_rec_quarantined);

  // every record leaves exactly one write or release, and a scrub finding none
  a_one_command :
  assert property (ctx_valid_s5 && !ctx_scrub_s4 && !ctx_hold |-> ctx_cmd_push);
  a_scrub_no_command :
  assert property (ctx_valid_s5 && ctx_scrub_s4 |-> !ctx_cmd_push && !ctx_hold);

  // the scrub takes only spare RAM cycles and commit slots without a record
  a_scrub_read_spare :
  assert property (ctx_scrub_read |-> ctx_phase == 2'd1 && !ctx_ram_write && !ctx_flush_busy &&
      !ctx_accept);
  a_scrub_slot :
  assert property (ctx_scrub_go |-> !ctx_accept && ctx_phase == 2'd0);

  // the counter port is sampled a cycle early, because the row check must hold
  // from stage 2 into stage 3 and a stall must never be raised under a decision
  a_perr_stable :
  assert property (ctx_valid_s2 && !ctx_hold |=> $stable(cnt_ctx_perr));
  a_stall_seen :
  assert property (ctx_decide && !ctx_scrub_s2 |-> !cnt_ctx_stall);

  // the scrub's check and a record in stage 1 never share the entry check
  a_scrub_check_alone :
  assert property (ctx_scrub_check |-> !ctx_valid_s1);

  // predicted parity equals generated parity when nothing is upset
  a_fit_parity :
  assert property (ctx_decide && ctx_write && ctx_final_fits |->
      ctx_fit_entry[MDK_CE_W-1:MDK_CE_DATA_W] == entry_parity(
      ctx_fit_entry[MDK_CE_DATA_W-1:0]
  ));
  a_new_parity :
  assert property (ctx_decide |-> ctx_entry_new[MDK_CE_W-1:MDK_CE_DATA_W] == entry_parity(
      ctx_entry_new[MDK_CE_DATA_W-1:0]
  ));
  a_new_open_copy :
  assert property (ctx_decide |-> ctx_entry_new[ENTRY_COPY] == ctx_entry_new[MDK_CE_OPEN]);

  // an entry left open holds fewer records than the limit, so the count of the
  // next record can neither reach past it nor wrap
  a_open_records :
  assert property (ctx_decide && ctx_entry_new[MDK_CE_OPEN] |->
      int'(ctx_entry_new[MDK_CE_RECS+:MDK_RECS_W]) < MDK_RECS_MAX);
  a_quarantine_open_records :
  assert property (ctx_decide && ctx_final_quarantine && ctx_final_entry_new[MDK_CE_OPEN] |->
      int'(ctx_final_entry_new[MDK_CE_RECS+:MDK_RECS_W]) < MDK_RECS_MAX);

  c_hold_for_chunk :
  cover property (ctx_valid_s3 && ctx_open && !ctx_head_valid);
  c_back_to_back :
  cover property (ctx_decide ##4 ctx_decide);
  c_err :
  cover property (ctx_err_valid);
  c_records_limit :
  cover property (ctx_decide && ctx_write && ctx_final_fits &&
                  int'(ctx_fit_entry[MDK_CE_RECS+:MDK_RECS_W]) == MDK_RECS_MAX);

endmodule

bind mdk_ctx mdk_ctx_sva u_mdk_ctx_sva (.*);
