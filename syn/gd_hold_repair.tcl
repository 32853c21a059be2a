# The flow's hold repair stops at its buffer limit in a block whose input ports drive many macro
# pins directly, so it runs once more here with a larger limit.
repair_timing -hold -max_buffer_percent 60 -verbose
