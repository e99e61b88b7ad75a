// Each waiver names the rule and the reason.
