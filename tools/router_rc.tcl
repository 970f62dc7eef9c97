# The platform's layer values were fitted on small designs and read the long wires of this layout
# light, so the repairs before routing met paths that missed once extracted. The router's
# estimates follow the extraction rules instead, through every later call of the platform script.
source $::env(PLATFORM_DIR)/setRC.tcl
set_extraction_rules_file -flow $::env(RCX_RULES)
