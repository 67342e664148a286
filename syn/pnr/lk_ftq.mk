# A register of the retire pointers takes a long path from i_retire_ftq and short ones from the
# other IFU inputs, which need the hold delay of the common clock arrival. A setup margin keeps
# the hold repair off the long path's last gates.
export SETUP_SLACK_MARGIN = 20
