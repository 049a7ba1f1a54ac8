+define+LGZ_MACROS
