# The RAMs are cut after elaboration and laid out on their own (htd_ram_1r1w_*.mk).
HTD_CUT_MODULES = htd_ram_1r1w

# The shared part has few cells and many pins, so its die is sized for the pins (3,141 pins need
# a perimeter of 302 um).
export CORE_UTILIZATION = 5
