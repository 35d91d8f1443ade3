// idscp_tb_irq_if: the asynchronous external interrupt inputs of idscp_top (64 lines; the
// harness connects the configured number).
interface idscp_tb_irq_if;

  logic [63:0] irq;

endinterface
