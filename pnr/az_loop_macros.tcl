# Loop engine macro placement

# Set the dump queue's register files in one row under the top edge, pins to the left. Each left
# edge lies 0.021 um short of an M5 track, because a track through the middle of the M4 pins draws
# the pins up on that one track, and a track just inside the edge runs pin wires into the register
# file's own supply strips.
set queue {u_queue.u_ram.gen_macros.gen_row\[0\].gen_column\[%d\].gen_128x64.u_macro}
foreach {column x} {2 97.191 1 114.615 0 131.991 3 149.415} {
  place_macro -macro_name [format $queue $column] -location [list $x 187.92] -orientation R0
}
