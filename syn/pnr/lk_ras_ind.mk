# The indirect results leave their P2 registers for the port with 150 to 210 ps to spare, most of
# it taken by the buffers of the hold repair at BC. A setup margin has the repair before routing
# move these paths to LVT cells and size them, so that routing leaves them met.
export SETUP_SLACK_MARGIN = 20
