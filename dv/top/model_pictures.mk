# the model's pictures for the clips whose top-level tests compare with the model instead of ffmpeg

.PHONY: top-model-pictures

top-model-pictures: top-model-refs
	dv/top/model_pictures.sh dv/top/model_pictures $(TOP_DIR)/model $(TOP_DIR)/ref $(TOP_DIR)/model_pictures

test-top-full: top-model-pictures
