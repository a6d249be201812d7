rtl/ingress/sd_ingress.v
rtl/ingress/sd_context.v
rtl/ingress/sd_issue.v
