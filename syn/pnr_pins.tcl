# Pins of a partition placed on its floorplan, before any cell is placed
source $::env(SCRIPTS_DIR)/load.tcl
load_design 2_floorplan.odb 2_floorplan.sdc

# The flow places the pins only after a first global placement, which we do not run here. Without
# placed cells the pins go to free slots in no useful order, so this shows only whether every pin
# finds a slot on the die edge on the layers and at the spacing of the flow's own step.
log_cmd place_pins \
  -hor_layers $::env(IO_PLACER_H) \
  -ver_layers $::env(IO_PLACER_V) \
  {*}[env_var_or_empty PLACE_PINS_ARGS]
puts "pnr_pins: every pin placed"
