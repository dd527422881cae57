# The clock pins of a lane's register files are reached through a longer routed branch than the
# CTS estimate, which took 9 ps of hold slack at the fast corner after routing, so hold repair
# aims at 20 ps.
export HOLD_SLACK_MARGIN = 20
