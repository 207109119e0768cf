+define+ALN_ASAP7_MACROS
-f syn/models.f
-f dv/unit/common/files.f
