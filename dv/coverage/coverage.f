--coverage-line
--coverage-user
dv/coverage/coverage.vlt
