// DMA path of the data buffer: W beats and snoop data merged under a byte mask, and R reads.
module lhn_databuf_dma
  import lhn_pkg::*;
#(
    parameter  int unsigned NUM_TRACKERS = 128,
    parameter  int unsigned RAM_W        = 292,
    localparam int unsigned TRK_IDX_W    = $clog2(NUM_TRACKERS),
    localparam int unsigned ROW_IDX_W    = TRK_IDX_W - 1,
    localparam int unsigned BANK_IDX_W   = 2
) (
    input logic clk,
    input logic rst_n,

    // LINE ALLOCATION
    input logic             al_valid,
    input logic [TRK_W-1:0] al_trk,
    input logic             al_dma_write,

    lhn_dma_if.databuf dma,

    // SNOOP DATA AT THE DAT-IN HEAD
    input  logic             din_snoop,   // head is a SnpRespData flit
    input  logic             din_ok,      // its line event has room
    input  logic [TRK_W-1:0] din_trk,
    input  logic             din_idx,
    input  logic             din_dirty,
    input  logic [RAM_W-1:0] din_row,
    output logic             din_divert,  // the flit belongs to a DMA write line
    output logic             din_done,    // the merged flit is written

    // BANK PORTS
    output logic                  mrg_req,
    output logic                  mrg_din,       // the request serves the DAT-in head
    output logic [BANK_IDX_W-1:0] mrg_bank,
    output logic [ ROW_IDX_W-1:0] mrg_row,
    output logic                  mrg_write,
    output logic [     RAM_W-1:0] mrg_wdata,
    input  logic                  mrg_grant,
    output logic                  rd_req,
    output logic [BANK_IDX_W-1:0] rd_bank,
    output logic [ ROW_IDX_W-1:0] rd_row,
    input  logic                  rd_grant,
    input  logic [     RAM_W-1:0] bank_rdata[4],

    // STROBES OF A MEMORY WRITE FLIT
    input  logic [     TRK_W-1:0] strb_trk,
    input  logic                  strb_idx,
    output logic [FLIT_BYTES-1:0] strb,

    // WRITE DATA COMPLETE
    output logic             evt_valid,
    output logic [TRK_W-1:0] evt_trk,
    output logic             evt_full,
    input  logic             evt_pop,

    output lhn_err_evt_t mrg_err,
    output lhn_err_evt_t rd_err
);

  localparam int unsigned WORD_W = 64;
  localparam int unsigned CELL_W = RAM_W / WORDS_PER_FLIT;
  localparam int unsigned LINE_BYTES = 2 * FLIT_BYTES;
  localparam int unsigned WORD_BYTES = WORD_W / 8;
  localparam int unsigned RSP_DEPTH = 4;

  // BYTE MASKS
  logic [NUM_TRACKERS-1:0]                 dma_line;
  logic [NUM_TRACKERS-1:0][LINE_BYTES-1:0] mask;

  assign strb = dma_line[strb_trk[TRK_IDX_W-1:0]] ?
      mask[strb_trk[TRK_IDX_W-1:0]][strb_idx*FLIT_BYTES+:FLIT_BYTES] : '1;

  assign din_divert = din_snoop && dma_line[din_trk[TRK_IDX_W-1:0]];

  // MERGE OPERATION
  // One flit is merged at a time. A flit whose mask is still empty is
  // written at once, so full-line bursts stream a beat a cycle.
  logic                      op_valid;
  logic                      op_din;  // snoop data, else a W beat
  logic [         TRK_W-1:0] op_trk;
  logic                      op_idx;
  logic [   FLIT_DATA_W-1:0] op_data;
  logic [    FLIT_BYTES-1:0] op_strb;
  logic [WORDS_PER_FLIT-1:0] op_poison;
  logic                      op_dirty;
  logic                      op_last;
  logic                      op_rd_wait;  // bank read granted, data next cycle
  logic                      op_merged;  // merged row held in op_row
  logic [         RAM_W-1:0] op_row;
  logic [    FLIT_BYTES-1:0] op_mask;
  logic                      op_need_read;
  logic                      op_skip;
  logic                      op_done;
  logic                      load_din;
  logic                      load_w;

  assign op_mask = mask[op_trk[TRK_IDX_W-1:0]][op_idx*FLIT_BYTES+:FLIT_BYTES];
  assign op_need_read = op_valid && !op_merged && (op_mask != '0);
  // Snoop data for a flit that the DMA wrote whole changes nothing.
  assign op_skip = op_valid && op_din && (&op_mask);

  assign mrg_bank = {op_trk[0], op_idx};
  assign mrg_row = op_trk[TRK_IDX_W-1:1];
  assign mrg_write = !op_need_read;
  // The last beat also needs the event register.
  assign mrg_req = op_valid && !op_skip && !op_rd_wait &&
      (op_need_read || !op_last || !evt_valid || evt_pop);
  assign mrg_din = op_din;
  assign op_done = (mrg_grant && mrg_write) || op_skip;

  assign load_din = din_divert && din_ok && (!op_valid || op_done) && !(op_valid && op_din);
  assign load_w = dma.bw_valid && !load_din && (!op_valid || op_done);
  assign dma.bw_ready = load_w;
  assign din_done = op_done && op_din;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_valid   <= 1'b0;
      op_rd_wait <= 1'b0;
      op_merged  <= 1'b0;
    end else begin
      op_rd_wait <= mrg_grant && !mrg_write;
      if (load_din || load_w) begin
        op_valid  <= 1'b1;
        op_merged <= 1'b0;
      end else if (op_done) begin
        op_valid <= 1'b0;
      end else if (op_rd_wait) begin
        op_merged <= 1'b1;
      end
    end
  end

  // Snoop data is sliced from its freshly encoded row, which has no error to correct.
  always_ff @(posedge clk) begin
    if (load_din) begin
      op_din   <= 1'b1;
      op_trk   <= din_trk;
      op_idx   <= din_idx;
      op_strb  <= '0;
      op_dirty <= din_dirty;
      op_last  <= 1'b0;
      for (int w = 0; w < WORDS_PER_FLIT; w++) begin
        op_data[w*WORD_W+:WORD_W] <= din_row[w*CELL_W+:WORD_W];
        op_poison[w]              <= din_row[w*CELL_W+CELL_W-1];
      end
    end else if (load_w) begin
      op_din    <= 1'b0;
      op_trk    <= dma.bw_trk;
      op_idx    <= dma.bw_idx;
      op_data   <= dma.bw_data;
      op_strb   <= dma.bw_strb;
      op_poison <= '0;
      op_dirty  <= 1'b0;
      op_last   <= dma.bw_last;
    end
  end

  // MERGE
  // W bytes replace the line bytes under their strobes. Snoop data fills
  // only the bytes that no W beat has written. A word keeps the snooped
  // poison unless the DMA wrote all eight of its bytes.
  logic [   FLIT_DATA_W-1:0] old_data;
  logic [WORDS_PER_FLIT-1:0] old_poison;
  logic                      old_ce;
  logic                      old_ue;
  logic [   FLIT_DATA_W-1:0] new_data;
  logic [WORDS_PER_FLIT-1:0] new_poison;
  logic [         RAM_W-1:0] new_row;
  logic [   FLIT_DATA_W-1:0] direct_data;
  logic [WORDS_PER_FLIT-1:0] direct_poison;
  logic [         RAM_W-1:0] direct_row;

  lhn_databuf_dec u_old_dec (
      .row   (bank_rdata[mrg_bank]),
      .data  (old_data),
      .poison(old_poison),
      .ce    (old_ce),
      .ue    (old_ue)
  );

  always_comb begin
    for (int b = 0; b < FLIT_BYTES; b++) begin
      logic take_new;
      take_new = op_din ? !op_mask[b] : op_strb[b];
      new_data[b*8+:8] = take_new ? op_data[b*8+:8] : old_data[b*8+:8];
    end
    for (int w = 0; w < WORDS_PER_FLIT; w++) begin
      if (op_din) begin
        new_poison[w] = old_poison[w] || (!(&op_mask[w*WORD_BYTES+:WORD_BYTES]) && op_poison[w]);
      end else begin
        new_poison[w] = !(&op_strb[w*WORD_BYTES+:WORD_BYTES]) && old_poison[w];
      end
    end
  end

  lhn_databuf_enc u_new_enc (
      .data  (new_data),
      .poison(new_poison),
      .row   (new_row)
  );

  always_ff @(posedge clk) begin
    if (op_rd_wait) op_row <= new_row;
  end

  // A flit with an empty mask holds no DMA byte yet.
  assign direct_data   = op_data;
  assign direct_poison = op_din ? op_poison : '0;

  lhn_databuf_enc u_direct_enc (
      .data  (direct_data),
      .poison(direct_poison),
      .row   (direct_row)
  );

  assign mrg_wdata = op_merged ? op_row : direct_row;

  // MASK UPDATE
  // Dirty snoop data makes the flit whole, so the memory write carries all
  // strobes. Clean data leaves the DMA strobes in place.
  logic [LINE_BYTES-1:0] line_mask_next;

  always_comb begin
    line_mask_next = mask[op_trk[TRK_IDX_W-1:0]];
    if (op_din) begin
      if (op_dirty) line_mask_next[op_idx*FLIT_BYTES+:FLIT_BYTES] = '1;
    end else begin
      line_mask_next[op_idx*FLIT_BYTES+:FLIT_BYTES] = op_mask | op_strb;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dma_line <= '0;
      mask     <= '0;
    end else begin
      if (op_done) mask[op_trk[TRK_IDX_W-1:0]] <= line_mask_next;
      if (al_valid) begin
        dma_line[al_trk[TRK_IDX_W-1:0]] <= al_dma_write;
        mask[al_trk[TRK_IDX_W-1:0]]     <= '0;
      end
    end
  end

  // WRITE DATA COMPLETE EVENT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt_valid <= 1'b0;
    end else if (op_done && !op_din && op_last) begin
      evt_valid <= 1'b1;
    end else if (evt_pop) begin
      evt_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (op_done && !op_din && op_last) begin
      evt_trk  <= op_trk;
      evt_full <= &line_mask_next;
    end
  end

  // R READS
  // Room in the answer FIFO is reserved before the bank is read.
  logic                           rd_inflight;
  logic [         BANK_IDX_W-1:0] rd_inflight_bank;
  logic [              TRK_W-1:0] rd_inflight_trk;
  logic [$clog2(RSP_DEPTH+1)-1:0] rsp_count;
  logic                           rd_space;
  logic [        FLIT_DATA_W-1:0] rd_data;
  logic [     WORDS_PER_FLIT-1:0] rd_poison;
  logic                           rd_ce;
  logic                           rd_ue;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           rsp_push_ready;  // read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */

  assign rd_space = 32'(rsp_count) + 32'(rd_inflight) < RSP_DEPTH;
  assign rd_req = dma.br_req_valid && rd_space;
  assign rd_bank = {dma.br_req_trk[0], dma.br_req_idx};
  assign rd_row = dma.br_req_trk[TRK_IDX_W-1:1];
  assign dma.br_req_ready = rd_grant;

  always_ff @(posedge clk) begin
    if (!rst_n) rd_inflight <= 1'b0;
    else rd_inflight <= rd_grant;
  end

  always_ff @(posedge clk) begin
    if (rd_grant) begin
      rd_inflight_bank <= rd_bank;
      rd_inflight_trk  <= dma.br_req_trk;
    end
  end

  lhn_databuf_dec u_rd_dec (
      .row   (bank_rdata[rd_inflight_bank]),
      .data  (rd_data),
      .poison(rd_poison),
      .ce    (rd_ce),
      .ue    (rd_ue)
  );

  lhn_fifo #(
      .WIDTH(FLIT_DATA_W + WORDS_PER_FLIT),
      .DEPTH(RSP_DEPTH)
  ) u_rsp_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rd_inflight),
      .push_ready(rsp_push_ready),
      .push_data ({rd_poison, rd_data}),
      .pop_valid (dma.br_rsp_valid),
      .pop_ready (dma.br_rsp_ready),
      .pop_data  ({dma.br_rsp_poison, dma.br_rsp_data}),
      .count     (rsp_count)
  );

  // ERRORS
  always_comb begin
    mrg_err       = '0;
    mrg_err.valid = op_rd_wait && (old_ce || old_ue);
    mrg_err.code  = old_ue ? ERR_BUF_UE : ERR_BUF_CE;
    mrg_err.trk   = op_trk;
    rd_err        = '0;
    rd_err.valid  = rd_inflight && (rd_ce || rd_ue);
    rd_err.code   = rd_ue ? ERR_BUF_UE : ERR_BUF_CE;
    rd_err.trk    = rd_inflight_trk;
  end

endmodule
