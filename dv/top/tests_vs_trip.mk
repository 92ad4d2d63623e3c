# Vector-sum trips and re-arms, joining a group while tripped, membership,
# the sum as capture source and reset with groups set.
TOP_NAMES += vs-trip vs-trip-commit vs-rearm vs-join-tripped vs-membership vs-capture vs-reset
