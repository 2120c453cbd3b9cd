# Each boxed instance becomes a cell of its part layout. The part's views are read as a macro, so
# the instance's own module is dropped. Every path must name exactly one cell.
foreach box $::env(KL_PNR_BOX_MAP) {
  lassign [split $box =] path part
  set selection "$::env(DESIGN_NAME)/$path"
  select -assert-count 1 $selection
  chtype -set kl_part_$part $selection
}
hierarchy -check -top $::env(DESIGN_NAME)
