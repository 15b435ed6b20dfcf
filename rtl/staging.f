rtl/staging/ibs_staging_pay_bank.sv
rtl/staging/ibs_staging_pay.sv
rtl/staging/ibs_staging_keys.sv
rtl/staging/ibs_staging_table.sv
rtl/staging/ibs_staging_half.sv
rtl/staging/ibs_staging_pool.sv
rtl/staging/ibs_staging_forecast_take.sv
rtl/staging/ibs_staging_forecast_slots.sv
rtl/staging/ibs_staging_forecast_level.sv
rtl/staging/ibs_staging_forecast_cmp.sv
rtl/staging/ibs_staging_forecast_win.sv
rtl/staging/ibs_staging_forecast_min.sv
rtl/staging/ibs_staging_forecast_core.sv
rtl/staging/ibs_staging_forecast.sv
rtl/staging/ibs_staging_admit.sv
rtl/staging/ibs_staging_raise.sv
rtl/staging/ibs_staging.sv
