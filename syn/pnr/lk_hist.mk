# Ports are left unbuffered. A buffer on each end cost the pass-through paths from i_p2_correct
# to o_p0 about 30 ps of their 70 ps, and the repair still buffers the ports whose loads need it.
export DONT_BUFFER_PORTS = 1

# The P2 and claim registers reach o_p2 and o_p2_claim with 140 to 160 ps to spare, most of it
# taken by the buffers of the hold repair at BC. A setup margin has the repair before routing move
# these paths to LVT cells and size them, so that routing leaves them met.
export SETUP_SLACK_MARGIN = 20
