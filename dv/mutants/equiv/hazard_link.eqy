# The hazard unit against its mutated copy, on a build whose trackers, victim entries
# and line blocks have one index width, so that the link width takes its second branch
[gold]
read_slang lhn_hazard_link_cfg_pkg.sv lhn_pkg.sv lhn_ffs.sv gold.sv --top lhn_hazard
prep -top lhn_hazard
async2sync

[gate]
read_slang lhn_hazard_link_cfg_pkg.sv lhn_pkg.sv lhn_ffs.sv gate.sv --top lhn_hazard_mutant
prep -top lhn_hazard_mutant
rename lhn_hazard_mutant lhn_hazard
async2sync

[strategy simple]
use sat
depth 5
