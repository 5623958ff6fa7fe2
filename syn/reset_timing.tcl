# Reset timing after placement

# The constraints leave the reset untimed because synthesis and placement see it unbuffered. Placement
# has now buffered it, so its recovery and removal checks are timed from here on.
unset_path_exceptions -from [get_ports rst_ni]
