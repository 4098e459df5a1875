module erd_exposure_model_selftest;
  import erd_pkg::*;
  import erd_exposure_model_pkg::*;
  import erd_exposure_model_stim_pkg::*;

  erd_exposure_model model;
  erd_exposure_scenarios scenarios;
  string failures[$];
  int checked = 0;

  initial begin
    order_result_t  order_result;
    report_result_t report_result;
    void'($urandom(1));
    model = new();
    configure(model);
    scenarios = new(model);
    for (int index = 0; index < SCENARIOS; index++) begin
      scenarios.build(index);
      foreach (scenarios.steps[step]) begin
        order_result  = empty_order_result();
        report_result = empty_report_result();
        if (scenarios.steps[step].kind == STEP_ORDER)
          order_result = model.apply_order(
              scenarios.steps[step].record,
              scenarios.steps[step].static_reason,
              scenarios.steps[step].session_rate
          );
        else report_result = model.apply_report(scenarios.steps[step].record);
        hand_check(failures, model, scenarios.steps[step], order_result, report_result);
        checked++;
      end
    end
    foreach (failures[index]) $display("FAIL model: %s", failures[index]);
    $display("model self-check: %0d steps, %0d failed", checked, failures.size());
    $finish;
  end

endmodule
