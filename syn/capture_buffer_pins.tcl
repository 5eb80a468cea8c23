# Port placement of bul_capture_buffer

# Keep the ports on the side edges of the central channel, where the logic
# sits, because no signal layer but Metal5 crosses the macro rows
set_io_pin_constraint -direction INPUT -region left:940-1290
set_io_pin_constraint -direction OUTPUT -region right:940-1290
