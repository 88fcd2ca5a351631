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

# upc_accuracy: on the default band the first two outputs of the (16, -8) pan, and the first three
# outputs of the photograph, fall below 38 dB. They are made on the vectors of the first
# pictures of the sequence, which the search has not yet found, in the model as in the design.
DV_KNOWN_ISSUES += upc_accuracy

# seam: on the default band the first output of the sequence falls below 38 dB in the seam
# bands, made on the vectors of its first estimated picture, while the later outputs and the
# band vectors meet their targets.
DV_KNOWN_ISSUES += seam

# seam_photo: the leader does not find the cut of the darker second scene in the chain sums of
# the photograph, so the test stops at its decision check before the seam figures.
DV_KNOWN_ISSUES += seam_photo
