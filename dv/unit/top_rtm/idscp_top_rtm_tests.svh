// idscp_top_rtm_tests.svh: the redundant-thread tests of the top-level suite (top_rtm_*, one
// folder dv/unit/<name>/ each; the shared classes in dv/unit/top_rtm/) and make_rtm_test(),
// which builds the test of a name (null for a name it does not know). Included by
// idscp_top_tests.svh, after the recovery tests' classes.
`include "top_rtm/idscp_top_rtm_sb.sv"
`include "top_rtm/idscp_top_rtm_test.sv"
`include "top_rtm_base/idscp_top_rtm_base_test.sv"
`include "top_rtm_other_writer/idscp_top_rtm_other_writer_test.sv"
`include "top_rtm_mismatch/idscp_top_rtm_mismatch_test.sv"
`include "top_rtm_irq/idscp_top_rtm_irq_test.sv"
`include "top_rtm_slack/idscp_top_rtm_slack_test.sv"
`include "top_rtm_ctrl/idscp_top_rtm_ctrl_test.sv"
`include "top_rtm_atomic/idscp_top_rtm_atomic_test.sv"
`include "top_rtm_csr_mismatch/idscp_top_rtm_csr_mismatch_test.sv"

function automatic idscp_top_test make_rtm_test(string name, idscp_top_env env);
  case (name)
    "top_rtm_base": begin
      idscp_top_rtm_base_test t = new(name, env);
      return t;
    end
    "top_rtm_other_writer": begin
      idscp_top_rtm_other_writer_test t = new(name, env);
      return t;
    end
    "top_rtm_mismatch": begin
      idscp_top_rtm_mismatch_test t = new(name, env);
      return t;
    end
    "top_rtm_irq": begin
      idscp_top_rtm_irq_test t = new(name, env);
      return t;
    end
    "top_rtm_slack": begin
      idscp_top_rtm_slack_test t = new(name, env);
      return t;
    end
    "top_rtm_ctrl": begin
      idscp_top_rtm_ctrl_test t = new(name, env);
      return t;
    end
    "top_rtm_atomic": begin
      idscp_top_rtm_atomic_test t = new(name, env);
      return t;
    end
    "top_rtm_csr_mismatch": begin
      idscp_top_rtm_csr_mismatch_test t = new(name, env);
      return t;
    end
    default: return null;
  endcase
endfunction
