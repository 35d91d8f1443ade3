// idscp_wdt_model: register-level model of the watchdog (WDT block and heartbeat block), written
// from the watchdog chapter and the watchdog and heartbeat tables of the register chapter.
// State: CTRL (enable, lock), STAGE1, STAGE2, MONITOR, the heartbeat flags, STATUS and
// RESET_CAUSE as the always-on domain holds them once every crossing has settled; a reset of
// the core domain alone changes none of them (reset() is the always-on reset). The test applies
// an access with wdt_access() / hb_access() when its response arrives (the access executed
// before it) and the heartbeats and expiries it has caused or observed with set_flags() /
// expire_stage1() / expire_stage2() / count_reset(). Timing (counter, crossings) is checked by
// the test against the chapter's bounds; this class gives the values and the event contents.
class idscp_wdt_model;

  typedef logic [31:0] word_t;

  localparam int unsigned Stage2Bit = 31;
  localparam word_t Stage1Reset = 32'h0000_FFFF;
  localparam word_t Stage2Reset = 32'h000F_FFFF;
  localparam int unsigned CauseCountLo = 16;
  localparam int unsigned CauseCountW = 8;

  int unsigned num_cmp;
  bit enable;
  bit lock;
  word_t stage1;
  word_t stage2;
  logic [7:0] monitor;
  logic [7:0] flags;
  word_t status;
  word_t reset_cause;  // [31] stage 2, bit h missed heartbeat, [23:16] watchdog resets
  int unsigned n_kicks;

  function new(int unsigned num_cmp);
    this.num_cmp = num_cmp;
    n_kicks = 0;
    reset();
  endfunction

  function automatic logic [7:0] hart_mask();
    return 8'(((1 << num_cmp) - 1) << 1);
  endfunction

  function void reset();
    enable = 1'b0;
    lock = 1'b0;
    stage1 = Stage1Reset;
    stage2 = Stage2Reset;
    monitor = '0;
    flags = '0;
    status = '0;
    reset_cause = '0;
  endfunction

  function automatic word_t apply_strb(word_t old_v, word_t new_v, logic [3:0] strb);
    word_t res;
    for (int b = 0; b < 4; b++) res[8*b+:8] = strb[b] ? new_v[8*b+:8] : old_v[8*b+:8];
    return res;
  endfunction

  // 1 when the WDT block answers the access with error (decode on addr[11:2]).
  function automatic bit wdt_error(idscp_pkg::rb_req_t r);
    logic [11:0] w;
    w = {r.addr[11:2], 2'b00};
    case (w)
      idscp_regmap_pkg::WDT_CTRL, idscp_regmap_pkg::WDT_STAGE1, idscp_regmap_pkg::WDT_STAGE2,
          idscp_regmap_pkg::WDT_MONITOR, idscp_regmap_pkg::WDT_FLAGS,
          idscp_regmap_pkg::WDT_STATUS, idscp_regmap_pkg::WDT_RESET_CAUSE:
      return 1'b0;
      idscp_regmap_pkg::WDT_KICK:
      return (r.master == idscp_pkg::RB_MST_EXT) || (r.master == idscp_pkg::RB_MST_DBG);
      default: return 1'b1;
    endcase
  endfunction

  function automatic bit is_kick(idscp_pkg::rb_req_t r);
    return r.write && (r.master == idscp_pkg::RB_MST_CC) &&
        ({r.addr[11:2], 2'b00} == idscp_regmap_pkg::WDT_KICK);
  endfunction

  // Read value of a WDT register (flags and status as settled).
  function automatic word_t wdt_read(logic [11:0] off);
    logic [11:0] w;
    w = {off[11:2], 2'b00};
    case (w)
      idscp_regmap_pkg::WDT_CTRL: return {30'h0, lock, enable};
      idscp_regmap_pkg::WDT_STAGE1: return stage1;
      idscp_regmap_pkg::WDT_STAGE2: return stage2;
      idscp_regmap_pkg::WDT_MONITOR: return {24'h0, monitor};
      idscp_regmap_pkg::WDT_FLAGS: return {24'h0, flags};
      idscp_regmap_pkg::WDT_STATUS: return status;
      idscp_regmap_pkg::WDT_RESET_CAUSE: return reset_cause;
      default: return '0;
    endcase
  endfunction

  // Executes an accepted WDT access; returns the expected response (error, rdata).
  function automatic void wdt_access(idscp_pkg::rb_req_t r, output bit err, output word_t rdata);
    logic [11:0] w;
    word_t v;
    w = {r.addr[11:2], 2'b00};
    err = wdt_error(r);
    rdata = '0;
    if (err) return;
    if (!r.write) begin
      rdata = wdt_read(w);
      return;
    end
    case (w)
      idscp_regmap_pkg::WDT_CTRL: begin
        if (!lock && r.strb[0]) begin
          enable = r.wdata[0];
          lock   = r.wdata[1];
        end
      end
      idscp_regmap_pkg::WDT_KICK: begin
        if (is_kick(r)) begin
          flags = '0;
          n_kicks++;
        end
      end
      idscp_regmap_pkg::WDT_STAGE1: if (!lock) stage1 = apply_strb(stage1, r.wdata, r.strb);
      idscp_regmap_pkg::WDT_STAGE2: if (!lock) stage2 = apply_strb(stage2, r.wdata, r.strb);
      idscp_regmap_pkg::WDT_MONITOR: begin
        if (!lock && r.strb[0]) monitor = r.wdata[7:0] & hart_mask();
      end
      idscp_regmap_pkg::WDT_STATUS: begin
        v = apply_strb('0, r.wdata, r.strb);
        status &= ~(v &{1'b1, 23'h0, hart_mask()});
      end
      idscp_regmap_pkg::WDT_RESET_CAUSE: begin
        // W1C: STAGE2 with strobe 3, MISSED with strobe 0; COUNT cleared by a write with
        // strobe 2 and any 1 in [23:16]. Not affected by lock.
        if (r.strb[3] && r.wdata[Stage2Bit]) reset_cause[Stage2Bit] = 1'b0;
        if (r.strb[0]) reset_cause[7:0] &= ~(r.wdata[7:0] & hart_mask());
        if (r.strb[2] && (r.wdata[CauseCountLo+:CauseCountW] != '0)) begin
          reset_cause[CauseCountLo+:CauseCountW] = '0;
        end
      end
      default: ;
    endcase
  endfunction

  // Heartbeat block: 1 = error; flag_h = hart whose flag the access sets (0: none).
  function automatic bit hb_access(idscp_pkg::rb_req_t r, output word_t rdata, output int flag_h);
    logic [11:0] w;
    w = {r.addr[11:2], 2'b00};
    rdata = '0;
    flag_h = 0;
    if (w == idscp_regmap_pkg::HEARTBEAT_SET) begin
      if (r.write && (r.master == idscp_pkg::RB_MST_CMP) && (r.hart >= 1) &&
          (int'(r.hart) <= int'(num_cmp)))
        flag_h = int'(r.hart);
      return 1'b0;
    end
    if (w == idscp_regmap_pkg::HEARTBEAT_FLAGS) begin
      if (!r.write) rdata = {24'h0, flags};
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function void set_flags(logic [7:0] m);
    flags |= m & hart_mask();
  endfunction

  // Harts that a stage-1 expiry with the current flags marks.
  function automatic logic [7:0] stage1_harts();
    return monitor & ~flags & hart_mask();
  endfunction

  function void expire_stage1();
    status[7:0] |= stage1_harts();
  endfunction

  // Stage-2 expiry: STATUS bit 31, RESET_CAUSE.STAGE2 and the monitored harts without their
  // flag in RESET_CAUSE.MISSED (flags of the expiry cycle).
  function void expire_stage2();
    status[Stage2Bit] = 1'b1;
    reset_cause[Stage2Bit] = 1'b1;
    reset_cause[7:0] |= stage1_harts();
  endfunction

  // A watchdog reset: the reset request fell because the core domain was seen in reset.
  function void count_reset();
    if (reset_cause[CauseCountLo+:CauseCountW] != '1) begin
      reset_cause[CauseCountLo+:CauseCountW] += 1'b1;
    end
  endfunction

  function automatic int unsigned reset_count();
    return int'(reset_cause[CauseCountLo+:CauseCountW]);
  endfunction

endclass
