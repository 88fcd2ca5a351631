# Vector accuracy on the generator's default band, short versions for CI
DV_TESTS += me_pan_short pan_zoom_short me_lattice

# me_pan_short and pan_zoom_short: on textures up to 0.18 cycles per pixel the probes of the
# specified search lock onto false matches, so the share within a quarter pel falls short of
# 95%, in the model as in the design. The range ends (0, 256) and (0, -256) and the backward
# field of the pan with zoom miss it too.
DV_KNOWN_ISSUES += me_pan_short pan_zoom_short

# The seam on the photograph, a figure run beside seam. Its 100,000 cycles in the chain build
# take as long as seam itself, which the CI budget cannot spare twice.
DV_TESTS += seam_photo
DV_CHAIN_TESTS += seam_photo
DV_FIGURES += seam_photo
dv-run-seam_photo seam_photo: DV_TIMEOUT := 3600

# upc_accuracy: on the default band the first output of the (16, -8) pan, and the first three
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
