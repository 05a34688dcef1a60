// Unit bench for the DMA path of the data buffer: W merge, snoop merge, strobes, poison, R reads.
module tb_databuf_dma;
  import lhn_pkg::*;

  localparam int unsigned NUM_TRACKERS = 128;
  localparam int unsigned LINE_BYTES = 2 * FLIT_BYTES;
  localparam int unsigned LINE_WORDS = 2 * WORDS_PER_FLIT;
  localparam int unsigned ROUNDS = 400;
  localparam int unsigned WAIT_LIMIT = 200;

  logic          clk;
  logic          rst_n;
  logic          dat_in_valid;
  lhn_dat_flit_t dat_in_flit;
  logic          dat_out_valid;
  lhn_dat_flit_t dat_out_flit;
  logic          dat_out_lcrd;

  lhn_dataout_if dout ();
  lhn_buf_wr_if mem_rdata ();
  lhn_buf_rd_if mem_wdata ();
  lhn_dma_if dma ();
  lhn_csr_if csr ();

  lhn_databuf #(
      .NUM_TRACKERS(NUM_TRACKERS)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .dout         (dout.buffer),
      .mem_rdata    (mem_rdata.buffer),
      .mem_wdata    (mem_wdata.buffer),
      .dma          (dma.databuf),
      .dat_in_valid (dat_in_valid),
      .dat_in_flit  (dat_in_flit),
      .dat_out_valid(dat_out_valid),
      .dat_out_flit (dat_out_flit),
      .dat_out_lcrd (dat_out_lcrd),
      .csr          (csr.databuf)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // REFERENCE LINE
  // The bench keeps its own byte model of the line: the bytes written by W
  // beats, the snooped bytes and the poison that the rules give.
  logic [7:0] ref_byte[LINE_BYTES];
  logic ref_mask[LINE_BYTES];
  logic ref_poison[LINE_WORDS];
  logic ref_dirty;
  logic ref_snooped;
  int unsigned errors;
  int unsigned cycle;
  int unsigned merges;
  int unsigned full_lines;
  int unsigned dirty_merges;
  int unsigned poison_kept;
  int unsigned poison_cleared;
  int unsigned reads;

  task automatic fail(input string msg);
    $display("ERROR cycle %0d: %s", cycle, msg);
    errors++;
  endtask

  always @(posedge clk) cycle++;

  function automatic logic [FLIT_DATA_W-1:0] random_data();
    logic [FLIT_DATA_W-1:0] data;
    for (int i = 0; i < FLIT_DATA_W / 32; i++) data[i*32+:32] = $urandom();
    return data;
  endfunction

  // IDLE INPUTS
  task automatic quiet();
    dat_in_valid = 1'b0;
    dat_in_flit = '0;
    dat_out_lcrd = 1'b0;
    dout.cd_valid = 1'b0;
    dout.at_valid = 1'b0;
    dout.al_valid = 1'b0;
    mem_rdata.valid = 1'b0;
    mem_wdata.req_valid = 1'b0;
    mem_wdata.rsp_ready = 1'b1;
    dma.bw_valid = 1'b0;
    dma.br_req_valid = 1'b0;
    dma.br_rsp_ready = 1'b1;
  endtask

  task automatic allocate(input int trk, input logic write);
    @(negedge clk);
    dout.al_valid = 1'b1;
    dout.al_trk = TRK_W'(trk);
    dout.al_dma_write = write;
    @(negedge clk);
    dout.al_valid = 1'b0;
  endtask

  // W BEATS
  task automatic send_beat(input int trk, input logic idx, input logic [FLIT_DATA_W-1:0] data,
                           input logic [FLIT_BYTES-1:0] strb, input logic last);
    int unsigned waited;
    @(negedge clk);
    dma.bw_valid = 1'b1;
    dma.bw_trk = TRK_W'(trk);
    dma.bw_idx = idx;
    dma.bw_data = data;
    dma.bw_strb = strb;
    dma.bw_last = last;
    waited = 0;
    while (!dma.bw_ready) begin
      @(negedge clk);
      if (++waited > WAIT_LIMIT) begin
        fail("W beat not taken");
        break;
      end
    end
    @(posedge clk);
    #1 dma.bw_valid = 1'b0;
    for (int b = 0; b < FLIT_BYTES; b++) begin
      if (strb[b]) begin
        ref_byte[idx*FLIT_BYTES+b] = data[b*8+:8];
        ref_mask[idx*FLIT_BYTES+b] = 1'b1;
      end
    end
  endtask

  task automatic wait_event(input int trk, input lhn_buf_evt_e kind, output logic full);
    int unsigned waited = 0;
    full = 1'b0;
    forever begin
      @(posedge clk);
      #1;
      if (dout.evt_valid) begin
        if (dout.evt_trk != TRK_W'(trk) || dout.evt_kind != kind) begin
          fail($sformatf(
               "event trk %0d kind %0d, expected trk %0d kind %0d",
               dout.evt_trk,
               dout.evt_kind,
               trk,
               kind
               ));
        end
        full = dout.evt_full;
        return;
      end
      if (++waited > WAIT_LIMIT) begin
        fail($sformatf("no event of kind %0d for trk %0d", kind, trk));
        return;
      end
    end
  endtask

  // SNOOP DATA
  task automatic send_snoop(input int trk, input logic dirty);
    logic [FLIT_DATA_W-1:0] data;
    logic [WORDS_PER_FLIT-1:0] poison;
    for (int idx = 0; idx < 2; idx++) begin
      data   = random_data();
      poison = ($urandom_range(0, 2) == 0) ? WORDS_PER_FLIT'($urandom()) : '0;
      @(negedge clk);
      dat_in_valid = 1'b1;
      dat_in_flit = '0;
      dat_in_flit.opcode = DAT_SNP_RESP_DATA;
      dat_in_flit.htrk = TRK_W'(trk);
      dat_in_flit.state = ST_I;
      dat_in_flit.dirty = dirty;
      dat_in_flit.idx = 1'(idx);
      dat_in_flit.data = data;
      dat_in_flit.poison = poison;
      @(negedge clk);
      dat_in_valid = 1'b0;
      for (int b = 0; b < FLIT_BYTES; b++) begin
        if (!ref_mask[idx*FLIT_BYTES+b]) ref_byte[idx*FLIT_BYTES+b] = data[b*8+:8];
      end
      for (int w = 0; w < WORDS_PER_FLIT; w++) begin
        logic dma_word = 1'b1;
        for (int b = 0; b < 8; b++) dma_word &= ref_mask[idx*FLIT_BYTES+w*8+b];
        if (!dma_word) begin
          ref_poison[idx*WORDS_PER_FLIT+w] = poison[w];
          if (poison[w]) poison_kept++;
        end else if (poison[w]) begin
          poison_cleared++;
        end
      end
    end
    ref_snooped = 1'b1;
    ref_dirty   = dirty;
  endtask

  // MEMORY WRITE READ-OUT
  // Strobes are all ones when dirty data came and the DMA's own bytes
  // otherwise. Data is compared on the strobed bytes only.
  task automatic check_memory_write(input int trk);
    for (int idx = 0; idx < 2; idx++) begin
      int unsigned waited = 0;
      @(negedge clk);
      mem_wdata.req_valid = 1'b1;
      mem_wdata.req_trk   = TRK_W'(trk);
      mem_wdata.req_idx   = 1'(idx);
      while (!mem_wdata.req_ready) begin
        @(negedge clk);
        if (++waited > WAIT_LIMIT) begin
          fail("memory write read not granted");
          break;
        end
      end
      @(posedge clk);
      #1 mem_wdata.req_valid = 1'b0;
      waited = 0;
      while (!mem_wdata.rsp_valid) begin
        @(posedge clk);
        #1;
        if (++waited > WAIT_LIMIT) begin
          fail("memory write data missing");
          break;
        end
      end
      for (int b = 0; b < FLIT_BYTES; b++) begin
        logic want_strb;
        want_strb = ref_dirty || ref_mask[idx*FLIT_BYTES+b];
        if (mem_wdata.rsp_strb[b] != want_strb) begin
          fail($sformatf(
               "trk %0d flit %0d byte %0d strobe %0d, expected %0d",
               trk,
               idx,
               b,
               mem_wdata.rsp_strb[b],
               want_strb
               ));
        end
        if (want_strb && mem_wdata.rsp_data[b*8+:8] != ref_byte[idx*FLIT_BYTES+b]) begin
          fail($sformatf(
               "trk %0d flit %0d byte %0d is %h, expected %h",
               trk,
               idx,
               b,
               mem_wdata.rsp_data[b*8+:8],
               ref_byte[idx*FLIT_BYTES+b]
               ));
        end
      end
      // A word without strobes does not reach memory and carries no poison.
      for (int w = 0; w < WORDS_PER_FLIT; w++) begin
        logic want_poison;
        logic used;
        used = ref_dirty;
        for (int b = 0; b < 8; b++) used |= ref_mask[idx*FLIT_BYTES+w*8+b];
        want_poison = used && ref_poison[idx*WORDS_PER_FLIT+w];
        if (mem_wdata.rsp_poison[w] != want_poison) begin
          fail($sformatf(
               "trk %0d flit %0d word %0d poison %0d, expected %0d",
               trk,
               idx,
               w,
               mem_wdata.rsp_poison[w],
               want_poison
               ));
        end
      end
      @(posedge clk);
    end
  endtask

  // ONE DMA WRITE
  // Beats of random flit and strobes, sometimes the whole line, then snoop
  // data in some rounds, then the memory write is read out.
  task automatic dma_write_round(input int trk);
    int unsigned beats;
    logic full;
    logic want_full;
    logic full_line;
    allocate(trk, 1'b1);
    foreach (ref_mask[b]) begin
      ref_mask[b] = 1'b0;
      ref_byte[b] = 'x;
    end
    foreach (ref_poison[w]) ref_poison[w] = 1'b0;
    ref_dirty = 1'b0;
    ref_snooped = 1'b0;
    full_line = $urandom_range(0, 3) == 0;
    beats = full_line ? 2 : $urandom_range(1, 6);
    for (int i = 0; i < int'(beats); i++) begin
      logic [FLIT_BYTES-1:0] strb;
      logic idx;
      if (full_line) begin
        strb = '1;
        idx  = 1'(i);
      end else begin
        unique case ($urandom_range(
            0, 3
        ))
          0: strb = '1;
          1: strb = FLIT_BYTES'(8'hFF) << (8 * $urandom_range(0, 3));
          2: strb = '0;
          default: strb = FLIT_BYTES'($urandom());
        endcase
        idx = 1'($urandom());
      end
      send_beat(trk, idx, random_data(), strb, i == int'(beats) - 1);
    end
    wait_event(trk, EVT_DMA_DATA, full);
    want_full = 1'b1;
    foreach (ref_mask[b]) want_full &= ref_mask[b];
    if (full != want_full) fail($sformatf("trk %0d full %0d, expected %0d", trk, full, want_full));
    if (want_full) full_lines++;
    if (!want_full && $urandom_range(0, 1) == 0) begin
      logic ignore;
      logic dirty;
      dirty = $urandom_range(0, 2) != 0;
      send_snoop(trk, dirty);
      wait_event(trk, EVT_SNOOP_DATA, ignore);
      merges++;
      if (dirty) dirty_merges++;
    end
    check_memory_write(trk);
  endtask

  // ONE DMA READ
  // The line comes from memory with random poison and is read back in the
  // order of the requests.
  task automatic dma_read_round(input int trk);
    logic [FLIT_DATA_W-1:0] data[2];
    logic [WORDS_PER_FLIT-1:0] poison[2];
    logic ignore;
    allocate(trk, 1'b0);
    for (int idx = 0; idx < 2; idx++) begin
      int unsigned waited = 0;
      data[idx]   = random_data();
      poison[idx] = ($urandom_range(0, 3) == 0) ? WORDS_PER_FLIT'($urandom()) : '0;
      @(negedge clk);
      mem_rdata.valid = 1'b1;
      mem_rdata.trk = TRK_W'(trk);
      mem_rdata.idx = 1'(idx);
      mem_rdata.data = data[idx];
      mem_rdata.poison = poison[idx];
      while (!mem_rdata.ready) begin
        @(negedge clk);
        if (++waited > WAIT_LIMIT) begin
          fail("memory data not taken");
          break;
        end
      end
      @(posedge clk);
      #1 mem_rdata.valid = 1'b0;
    end
    wait_event(trk, EVT_MEM_DATA, ignore);
    for (int n = 0; n < 3; n++) begin
      int unsigned waited = 0;
      int idx;
      idx = (n == 2) ? 0 : n;
      @(negedge clk);
      dma.br_req_valid = 1'b1;
      dma.br_req_trk   = TRK_W'(trk);
      dma.br_req_idx   = 1'(idx);
      while (!dma.br_req_ready) begin
        @(negedge clk);
        if (++waited > WAIT_LIMIT) begin
          fail("R read not granted");
          break;
        end
      end
      @(posedge clk);
      #1 dma.br_req_valid = 1'b0;
      waited = 0;
      while (!dma.br_rsp_valid) begin
        @(posedge clk);
        #1;
        if (++waited > WAIT_LIMIT) begin
          fail("R data missing");
          break;
        end
      end
      if (dma.br_rsp_data != data[idx] || dma.br_rsp_poison != poison[idx]) begin
        fail($sformatf(
             "trk %0d R flit %0d differs (poison %b, expected %b)",
             trk,
             idx,
             dma.br_rsp_poison,
             poison[idx]
             ));
      end
      reads++;
      @(posedge clk);
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle  = 0;
    quiet();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (2) @(posedge clk);

    for (int round = 0; round < int'(ROUNDS); round++) begin
      int trk;
      trk = $urandom_range(0, NUM_TRACKERS - 1);
      if ($urandom_range(0, 3) == 0) dma_read_round(trk);
      else dma_write_round(trk);
    end

    $display(
        "rounds %0d, full lines %0d, snoop merges %0d (%0d dirty), poison kept %0d, cleared %0d, R flits %0d",
        ROUNDS, full_lines, merges, dirty_merges, poison_kept, poison_cleared, reads);
    if (full_lines == 0 || dirty_merges == 0 || poison_kept == 0 || poison_cleared == 0 || reads == 0)
      fail("a case was not reached");
    if (errors == 0) $display("PASS");
    else $display("FAIL %0d errors", errors);
    $finish;
  end

endmodule
