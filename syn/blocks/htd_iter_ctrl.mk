# The controller has 548 pins on 2,354 cells, so its die is laid out at 20% for the pins.
export CORE_UTILIZATION = 20
