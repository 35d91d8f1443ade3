// idscp_cmp_layout: memory layout of the compute-core tests for one configuration. Each hart h
// (index 0..N-1) has its own code area (in the ITCM or in cacheable external memory) and its own
// data areas (DTCM, cacheable external, device, shared registers, fast page); the ITCM also
// holds a read-only data area shared by all harts. Areas are disjoint between harts, so that
// every hart's reference model is independent.
class idscp_cmp_layout;

  localparam logic [31:0] ExtCodeBase = 32'h8000_0000;
  localparam logic [31:0] ExtDataBase = 32'h8010_0000;
  localparam logic [31:0] DevDataBase = 32'h9000_0000;
  localparam logic [31:0] RegDataBase = 32'h0020_3800;
  localparam logic [31:0] FastPageData = 32'hFFFF_F900;
  localparam int unsigned AreaBytes = 256;

  idscp_cfg_pkg::cfg_t cfg;

  function new(idscp_cfg_pkg::cfg_t cfg);
    this.cfg = cfg;
  endfunction

  function int unsigned itcm_code_bytes();
    return cfg.itcm_bytes / (2 * cfg.num_cmp_harts);
  endfunction

  function logic [31:0] itcm_code(int unsigned h);
    return idscp_pkg::ItcmBase + h * itcm_code_bytes();
  endfunction

  function logic [31:0] ext_code(int unsigned h);
    return ExtCodeBase + h * 32'h4000;
  endfunction

  function logic [31:0] itcm_rodata();
    return idscp_pkg::ItcmBase + cfg.itcm_bytes / 2;
  endfunction

  function logic [31:0] dtcm_data(int unsigned h);
    return idscp_pkg::DtcmBase + h * AreaBytes;
  endfunction

  function logic [31:0] ext_data(int unsigned h);
    return ExtDataBase + h * 32'h400;
  endfunction

  function logic [31:0] dev_data(int unsigned h);
    return DevDataBase + h * AreaBytes;
  endfunction

  function logic [31:0] reg_data(int unsigned h);
    return RegDataBase + h * 32'h40;
  endfunction

  function logic [31:0] fp_data(int unsigned h);
    return FastPageData + h * 32'h40;
  endfunction

  // Byte offset in the DTCM of the private window (firewall default).
  function logic [31:0] fw_base();
    return cfg.dtcm_bytes * 7 / 8;
  endfunction

  function logic [31:0] fw_size();
    return cfg.dtcm_bytes / 8;
  endfunction

endclass
