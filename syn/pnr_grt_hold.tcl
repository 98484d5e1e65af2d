# Sourced by the OpenROAD flow at the start of global routing. The timing
# repair after global routing reads HOLD_SLACK_MARGIN, so from here on every
# design is repaired to 20 ps of hold on global-route parasitics, which leaves
# room for the hold that detailed routing takes (up to 17 ps seen).
set ::env(HOLD_SLACK_MARGIN) 20
