# The platform's own track file lays Metal2 and Metal4 at 0.42 um and Metal3
# and Metal5 at 0.48 um, the other way round from the tech LEF. Vertical Metal2
# tracks 0.42 um apart miss the 0.48 um site grid that the cell pins sit on, so
# the tracks here follow the tech LEF.
foreach layer {Metal1 Metal2 Metal3 Metal4 Metal5} {
  make_tracks $layer -x_offset 0.0 -x_pitch 0.48 -y_offset 0.0 -y_pitch 0.42
}
make_tracks TopMetal1 -x_offset 1.64 -x_pitch 2.28 -y_offset 1.64 -y_pitch 2.28
make_tracks TopMetal2 -x_offset 2.0 -x_pitch 4.0 -y_offset 2.0 -y_pitch 4.0
