// idscp_fe_pkg: types private to the compute-core front end.
// Fetch-block descriptors carried from F1 to F2 (or through the ITCM fetch pipeline), the
// prediction made in F1 for one block, fetch-buffer entries and the fetch-source decode.
package idscp_fe_pkg;

  import idscp_pkg::*;
  import idscp_cmp_pkg::*;

  localparam int unsigned HwPerBlock = 4;  // halfwords per 64-bit fetch block
  localparam int unsigned HwIdxW = 2;  // halfword index inside a block
  localparam int unsigned BlockOffW = 3;  // byte offset bits of a block
  localparam int unsigned BlockAddrW = AddrW - BlockOffW;  // block address bits [31:3]
  localparam logic [15:0] CEbreak = 16'h9002;  // C.EBREAK

  typedef logic [BlockAddrW-1:0] block_addr_t;
  typedef logic [HwIdxW-1:0] hw_idx_t;
  typedef logic [HartIdW-1:0] hart_idx_t;  // hart index h = hart id - 1

  // Where a fetch block comes from, decided from its address in F1.
  typedef enum logic [1:0] {
    FETCH_CACHE = 2'd0,  // cacheable external segment: I-cache lookup
    FETCH_ITCM  = 2'd1,  // ITCM through the TCM port
    FETCH_FAULT = 2'd2   // no access: block delivered with an instruction access fault
  } fetch_src_e;

  // Prediction made in F1 for one fetch block.
  typedef struct packed {
    logic               hit;      // BTB hit: the history was shifted by this block
    logic               taken;    // fetch continued at target after halfword off
    hw_idx_t            off;      // last halfword of the predicted instruction in the block
    addr_t              target;   // predicted target, zero when not taken
    logic [GhrW-1:0]    ghr;      // hart history before this block's prediction
    logic [RasPtrW-1:0] ras_ptr;  // hart return-stack pointer before this block's prediction
  } fe_pred_t;

  // Fetch block in flight between F1 and the fetch buffer.
  typedef struct packed {
    hart_idx_t hart_idx;
    addr_t     pc;        // fetch address; bits [2:1] give the first valid halfword
    fe_pred_t  pred;
  } fe_fetch_t;

  // One fetch-buffer entry (a 64-bit block).
  typedef struct packed {
    block_addr_t                 block;
    dword_t                      data;
    logic [HwPerBlock-1:0]       hw_valid;  // halfwords still to be delivered (contiguous)
    logic [HwPerBlock-1:0]       is32;      // predecode: halfword bits [1:0] are 2'b11
    logic [HwPerBlock-1:0]       sys;       // predecode: starts an instruction that W redirects
    cmp_pd_hw_t [HwPerBlock-1:0] pd;        // predecode of each halfword for issue select
    logic                        error;     // instruction access fault for the whole block
    fe_pred_t                    pred;
  } fe_buf_entry_t;

  // Fetch source of a block address. ITCM beyond the configured size, internal regions other
  // than the ITCM, and external segments not enabled for compute or not cacheable fault.
  function automatic fetch_src_e fetch_src_of(addr_t pc, seg_attr_t [NumSegments-1:0] seg_attr,
                                              int unsigned itcm_bytes);
    fetch_src_e src;
    logic [$clog2(NumSegments)-1:0] seg;
    seg = pc[AddrW-1:SegmentBits];
    src = FETCH_FAULT;
    case (decode_region(
        pc
    ))
      REGION_ITCM: begin
        if ({12'd0, pc[TcmWindowBits-1:0]} < itcm_bytes) begin
          src = FETCH_ITCM;
        end
      end
      REGION_EXTERNAL: begin
        if (seg_attr[seg].cmp_enable && seg_attr[seg].cacheable) begin
          src = FETCH_CACHE;
        end
      end
      default: src = FETCH_FAULT;
    endcase
    return src;
  endfunction

  // Predecode of one halfword taken as the first halfword of an instruction: 1 for the
  // instructions after which the hart's stream never continues at the next address without a
  // redirect from W: SYSTEM with funct3 0 (ECALL, EBREAK, MRET, WFI; the other encodings are
  // illegal and trap), FENCE.I, and C.EBREAK. Opcode and funct3 of a 32-bit instruction are in
  // its first halfword, so the halfword alone decides.
  function automatic logic hw_redirects(logic [15:0] hw);
    logic is32;
    is32 = (hw[1:0] == 2'b11);
    return (is32 && (hw[6:0] == idscp_riscv_pkg::OPC_SYSTEM) &&
            (hw[14:12] == idscp_riscv_pkg::F3_PRIV)) ||
        (is32 && (hw[6:0] == idscp_riscv_pkg::OPC_MISC_MEM) &&
         (hw[14:12] == idscp_riscv_pkg::F3_FENCE_I)) || (hw == CEbreak);
  endfunction

  // Halfwords [start, last] of a block.
  function automatic logic [HwPerBlock-1:0] hw_range(hw_idx_t start, hw_idx_t last);
    logic [HwPerBlock-1:0] mask;
    for (int unsigned i = 0; i < HwPerBlock; i++) begin
      mask[i] = (hw_idx_t'(i) >= start) && (hw_idx_t'(i) <= last);
    end
    return mask;
  endfunction

endpackage
