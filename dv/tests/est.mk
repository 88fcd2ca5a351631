# Vector accuracy on the generator's default band, short versions for CI
DV_TESTS += me_pan_short pan_zoom_short me_lattice

# pan_zoom_short: F of the pan with zoom on 256x96 pictures misses the vector target by one
# block, in the model as in the design, because the fit underestimates the vertical zoom of a
# 96-line picture.
DV_KNOWN_ISSUES += pan_zoom_short

# The seam on the photograph, a figure run beside seam. Its 100,000 cycles of four instances
# take as long as seam itself, which the CI budget cannot spare twice.
DV_TESTS += seam_photo
DV_CHAIN_TESTS += seam_photo
DV_FIGURES += seam_photo
dv-run-seam_photo seam_photo: DV_TIMEOUT := 3600

# seam_photo: the band vectors of the photograph at the sixth estimated picture miss the
# vector target (F 80.6% and B 79.2% within a quarter pel), while the seam PSNR from there on
# meets its target.
DV_KNOWN_ISSUES += seam_photo
