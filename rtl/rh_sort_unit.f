-f rtl/common/rh_common.f
-f rtl/sort/rh_sort.f
