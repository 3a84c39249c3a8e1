# Pins are placed in the floorplan, so the flow skips its first global placement,
# which only serves to place pins. Its pin step places them again, still before any
# cell is placed. The layers are the platform's pin layers, which the floorplan step
# does not see.
place_pins -hor_layers Metal3 -ver_layers Metal2
