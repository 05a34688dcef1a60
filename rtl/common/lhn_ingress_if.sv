// Candidate request from ingress to the coherence pipeline's P1, and home messages back.
interface lhn_ingress_if;
  import lhn_pkg::*;

  // CANDIDATE
  logic cand_valid;
  lhn_ingress_req_t cand;
  logic cand_take;  // P1 takes the candidate this cycle

  // P1 CONSTRAINTS FOR THIS CYCLE
  logic [BANKS-1:0] blk_bank;  // bank written by P6
  logic [4:0] blk_set_valid;  // passes in P2 to P6
  logic [4:0][SET_W_MAX-1:0] blk_set;
  logic [TRK_W-1:0] free_count;  // free general trackers, less the last take

  // DMA CANDIDATE AND THE RETRY QUEUE
  logic dma_wait;  // the I/O port offers a candidate
  logic dma_took;  // P1 took a DMA candidate this cycle
  logic dma_admit;  // a DMA candidate may take a tracker

  // RETRY AND CREDITGRANT TO RSP OUT
  logic msg_valid;
  lhn_rsp_flit_t msg;
  logic msg_take;  // RSP out can send a message, taken with msg_valid

  modport ingress(
      output cand_valid,
      output cand,
      input cand_take,
      input blk_bank,
      input blk_set_valid,
      input blk_set,
      input free_count,
      input dma_wait,
      input dma_took,
      output dma_admit,
      output msg_valid,
      output msg,
      input msg_take
  );

  modport tracker(
      input cand_valid,
      input cand,
      output cand_take,
      output blk_bank,
      output blk_set_valid,
      output blk_set,
      output free_count,
      output dma_wait,
      output dma_took,
      input dma_admit,
      input msg_valid,
      input msg,
      output msg_take
  );
endinterface
