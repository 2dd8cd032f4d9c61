+incdir+dv/tb/top_env
+incdir+dv/tb/top_cmds
+incdir+dv/tb/top_time
+incdir+dv/tb/top_axi
+incdir+dv/tb/top_reset
+incdir+dv/tb/top_r1
+incdir+dv/tb/top_50ms
+incdir+dv/tb/top_smoke
+incdir+dv/tb/top_notch
+incdir+dv/tb/top_acq
+incdir+dv/tb/top_epoch
+incdir+dv/tb/top_lock
+incdir+dv/tb/top_fe
+incdir+dv/tb/regs_map
+incdir+dv/tb/top_codes
+incdir+dv/tb/top_hold
+incdir+dv/tb/top_gate
+incdir+dv/tb/top_iface_fe
+incdir+dv/tb/top_iface_time
+incdir+dv/tb/top_cmd_restart
+incdir+dv/tb/top_cmd_loss
+incdir+dv/tb/top_cmd_order
+incdir+dv/tb/top_event_order
+incdir+dv/tb/top_notch_snap
+incdir+dv/tb/top_fe_core_reset
+incdir+dv/tb/top_epoch_set
+incdir+dv/tb/top_epoch_loss
+incdir+dv/tb/top_epoch_commit
+incdir+dv/tb/top_epoch_strobe
+incdir+dv/tb/top_epoch_far
-f rtl/nen_top.f
-f dv/model/nen_model.f
dv/model/nen_model_time.c
dv/model/nen_model_time_dpi.sv
dv/model/nen_model_epoch.c
dv/model/nen_model_epoch_dpi.c
dv/model/nen_model_epoch_dpi.sv
dv/model/nen_model_lock.c
dv/model/nen_model_lock_dpi.c
dv/model/nen_model_lock_dpi.sv
dv/model/nen_model_acq.c
dv/model/nen_model_acq_dpi.c
dv/model/nen_model_acq_dpi.sv
dv/tb/regs_map/regs_table.c
dv/tb/regs_map/chan_table.c
dv/tb/regs_map/map_table.c
dv/common/nen_rf_driver.sv
dv/common/nen_axil_host.sv
dv/common/nen_axi_mem.sv
dv/common/nen_code_ram_model.sv
dv/tb/regs_map/regs_chan_check.sv
dv/tb/regs_map/regs_block_check.sv
dv/tb/top_r1/nen_top_lane_probe.sv
dv/tb/top_hold/nen_top_hold_probe.sv
dv/tb/top_hold/nen_top_hold_record_probe.sv
dv/tb/top_epoch_loss/nen_top_loss_lane_probe.sv
dv/tb/top_epoch_loss/nen_top_loss_epoch_probe.sv
dv/tb/top_epoch_commit/nen_top_commit_probe.sv
dv/tb/top_env/nen_top_entry_probe.sv
dv/tb/top_env/tb_top.sv
-f dv/cover/cover.f
dv/cover/nen_top_coverage.vlt
