# Flow hook after the synth step: kept modules get no new ports, and buffers,
# the clock tree and tie cells stay on one side of their ports. The setting is
# stored in the database, so every later stage has it.
set_opt_config -keep_module_ports 1
report_opt_config
