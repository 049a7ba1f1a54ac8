# Murphi models of the translation cache

.PHONY: model

model:
	bash model/run_models.sh
