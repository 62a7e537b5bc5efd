# Hook of the flow's synth step, before 1_synth.odb is written: laypnr keeps
# the ports of kept modules from the first step on. Without it, buffers, the
# clock tree and tie cells may cross the reset synchronizer's border. The
# setting is stored in the design, so later stages take it from the database.
set_opt_config -keep_module_ports 1
report_opt_config
