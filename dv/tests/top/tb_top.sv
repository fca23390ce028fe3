// Shared top-level testbench
module tb_top;
  import jv_tb_pkg::*;

  jv_top_env env ();

  tb_top_intra top_intra ();

  tb_top_regs top_regs ();

  tb_top_p top_p ();

  tb_period period ();

  // Run the test that +test= names
  initial begin
    string test = jv_plusarg_string("test", "");
    case (test)
      "top_intra": top_intra.main();
      "top_regs": top_regs.main();
      "top_p": top_p.main();
      "period": begin
        period.active = 1'b1;
        top_p.main();
      end
      default: begin
        $display("TEST FAILED: no test named \"%s\" in the top-level testbench", test);
        $finish;
      end
    endcase
  end

endmodule
