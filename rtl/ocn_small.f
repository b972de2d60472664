-f rtl/ocn.f
+define+OCN_NUM_FUNC=4
+define+OCN_NUM_IOQ=8
+define+OCN_NUM_VEC=16
+define+OCN_NUM_NS=8
+define+OCN_NUM_TAG=64
+define+OCN_FETCH_RD_SLOTS=8
+define+OCN_LIST_RD_SLOTS=8
+define+OCN_DATA_RD_SLOTS=16
+define+OCN_HOST_WR_SLOTS=16
