rtl/portal/lgz_portal_table.v
rtl/portal/lgz_portal.v
